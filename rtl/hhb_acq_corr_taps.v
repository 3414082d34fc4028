module hhb_acq_corr_taps #(
    parameter integer TAPS = 127
) (
    input  wire                   clk,
    input  wire                   in_valid,
    input  wire        [TAPS-1:0] tap_sign,
    input  wire        [TAPS-1:0] tap_first,
    input  wire signed [    24:0] in_term,
    input  wire signed [    24:0] in_term_neg,
    output wire signed [    30:0] out_corr
);

  localparam integer DIFF_W = 25;
  localparam integer CORR_W = 31;
  localparam integer DIFF_MAX = 1 << (DIFF_W - 2);

  // transposed correlator, two registers per tap for the one-symbol spacing
  // The taps are neither reset nor cleared. The tap of the first word symbol
  // drops the partial sum from behind it, so the output holds only samples of
  // this burst once that tap has been written, and the taps beyond it are never read.
  wire signed [CORR_W-1:0] chain[0:TAPS];

  assign chain[TAPS] = {CORR_W{1'b0}};

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      // the sum grows by one product per tap towards the output
      localparam integer TAP_W = $clog2((TAPS - tap) * DIFF_MAX + 1) + 1;

      reg signed [TAP_W-1:0] near_reg;
      reg signed [TAP_W-1:0] far_reg;

      wire signed [TAP_W-1:0] term_pos = {
        {(TAP_W - DIFF_W + 1) {in_term[DIFF_W-1]}}, in_term[DIFF_W-2:0]
      };
      wire signed [TAP_W-1:0] term_neg = {
        {(TAP_W - DIFF_W + 1) {in_term_neg[DIFF_W-1]}}, in_term_neg[DIFF_W-2:0]
      };
      wire signed [TAP_W-1:0] term = tap_sign[tap] ? term_neg : term_pos;
      wire signed [TAP_W-1:0] partial = tap_first[tap] ? {TAP_W{1'b0}} : chain[tap+1][TAP_W-1:0];

      always @(posedge clk) begin
        if (in_valid) begin
          near_reg <= partial + term;
          far_reg  <= near_reg;
        end
      end

      if (TAP_W < CORR_W) begin : g_extend
        assign chain[tap] = {{(CORR_W - TAP_W) {far_reg[TAP_W-1]}}, far_reg};
      end else begin : g_full
        assign chain[tap] = far_reg;
      end
    end
  endgenerate

  assign out_corr = g_tap[0].near_reg;

endmodule
