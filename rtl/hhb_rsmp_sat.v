module hhb_rsmp_sat #(
    parameter integer IN_W  = 36,
    parameter integer SHIFT = 16,
    parameter integer OUT_W = 16
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] in_data,
    output reg  [OUT_W-1:0] out_data
);

  localparam integer SCALED_W = IN_W - SHIFT;
  localparam signed [SCALED_W-1:0] SAT_MAX = (1 <<< (OUT_W - 1)) - 1;
  localparam signed [SCALED_W-1:0] SAT_MIN = -(1 <<< (OUT_W - 1));

  // the rounding constant is already in the sum, the low bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [IN_W-1:0] sum = in_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] scaled = sum[IN_W-1:SHIFT];

  always @(posedge clk) begin
    if (scaled > SAT_MAX) begin
      out_data <= SAT_MAX[OUT_W-1:0];
    end else if (scaled < SAT_MIN) begin
      out_data <= SAT_MIN[OUT_W-1:0];
    end else begin
      out_data <= scaled[OUT_W-1:0];
    end
  end

endmodule
