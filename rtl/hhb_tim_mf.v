`include "hhb_defs.vh"

module hhb_tim_mf #(
    parameter integer SIDE_W   = 24,
    parameter integer KIND_LSB = 21
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_valid,
    input  wire [      31:0] s_data,
    input  wire [SIDE_W-1:0] s_side,
    output wire              m_valid,
    output wire [      31:0] m_data,
    output wire [SIDE_W-1:0] m_side
);

  `include "gen/hhb_tim_mf_coef.vh"

  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer SMP_W = 16;
  localparam integer LENGTH = 2 * MF_HALF + 1;
  localparam integer PAIR_W = SMP_W + 1;
  localparam integer PROD_W = PAIR_W + MF_COEF_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer OUT_SHIFT = 13;
  localparam integer LATENCY = 2;

  wire [KIND_W-1:0] in_kind = s_side[KIND_LSB+:KIND_W];
  wire shift = s_valid && (in_kind == `HHB_KIND_DATA);

  // valid and side delay line
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [SIDE_W-1:0] side_pipe_reg[0:LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    side_pipe_reg[0] <= s_side;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      side_pipe_reg[stage] <= side_pipe_reg[stage-1];
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_side  = side_pipe_reg[LATENCY-1];

  localparam [SUM_W-1:0] OUT_ROUND = 1 << (OUT_SHIFT - 1);

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      // delay line, index LENGTH-1 is the newest interpolant
      reg signed [SMP_W-1:0] line_reg[0:LENGTH-1];
      reg signed [SMP_W-1:0] line_next[0:LENGTH-1];
      reg signed [PAIR_W-1:0] pair[0:MF_HALF];
      reg signed [PROD_W-1:0] prod_reg[0:MF_HALF];
      reg signed [SUM_W-1:0] total;
      reg signed [SMP_W-1:0] out_reg;
      wire [SUM_W-OUT_SHIFT-SMP_W:0] total_top = total[SUM_W-1:OUT_SHIFT+SMP_W-1];

      integer line_tap;
      integer pair_tap;
      integer prod_tap;
      integer sum_tap;

      always @(*) begin
        for (line_tap = 0; line_tap < LENGTH - 1; line_tap = line_tap + 1) begin
          line_next[line_tap] = line_reg[line_tap+1];
        end
        line_next[LENGTH-1] = s_data[part*SMP_W+:SMP_W];
      end

      // No reset on the line. Every pass starts 12 interpolants ahead of its
      // first output that is used, so that output never reads an older entry.
      always @(posedge clk) begin
        if (shift) begin
          for (line_tap = 0; line_tap < LENGTH; line_tap = line_tap + 1) begin
            line_reg[line_tap] <= line_next[line_tap];
          end
        end
      end

      // symmetric pre-add on the shifted line, index is the distance from the centre
      // only beats that shift are used, so the products of other cycles may be stale
      always @(*) begin
        pair[0] = {line_next[MF_HALF][SMP_W-1], line_next[MF_HALF]};
        for (pair_tap = 1; pair_tap <= MF_HALF; pair_tap = pair_tap + 1) begin
          pair[pair_tap] = {line_next[MF_HALF-pair_tap][SMP_W-1], line_next[MF_HALF-pair_tap]} +
              {line_next[MF_HALF+pair_tap][SMP_W-1], line_next[MF_HALF+pair_tap]};
        end
      end

      always @(posedge clk) begin
        for (prod_tap = 0; prod_tap <= MF_HALF; prod_tap = prod_tap + 1) begin
          prod_reg[prod_tap] <= pair[prod_tap] * $signed(MF_COEF[prod_tap*MF_COEF_W+:MF_COEF_W]);
        end
      end

      // adder tree with the rounding constant, then saturation
      always @(*) begin
        total = $signed(OUT_ROUND);
        for (sum_tap = 0; sum_tap <= MF_HALF; sum_tap = sum_tap + 1) begin
          total = total + {{(SUM_W - PROD_W) {prod_reg[sum_tap][PROD_W-1]}}, prod_reg[sum_tap]};
        end
      end

      always @(posedge clk) begin
        if (total_top == {(SUM_W - OUT_SHIFT - SMP_W + 1) {1'b0}} ||
            total_top == {(SUM_W - OUT_SHIFT - SMP_W + 1) {1'b1}}) begin
          out_reg <= total[OUT_SHIFT+SMP_W-1:OUT_SHIFT];
        end else begin
          out_reg <= {total[SUM_W-1], {(SMP_W - 1) {!total[SUM_W-1]}}};
        end
      end

      assign m_data[part*SMP_W+:SMP_W] = out_reg;
    end
  endgenerate

endmodule
