`include "hhb_defs.vh"

module hhb_tim_mf #(
    parameter integer SIDE_W   = 23,
    parameter integer KIND_LSB = 20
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
  localparam integer SUM_W = PROD_W + 4;
  localparam integer OUT_SHIFT = 17;
  localparam integer GROUPS = 4;
  localparam integer LATENCY = 5;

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
      reg signed [PAIR_W-1:0] pair_reg[0:MF_HALF];
      reg signed [PROD_W-1:0] prod_reg[0:MF_HALF];
      reg signed [SUM_W-1:0] group_reg[0:GROUPS-1];
      reg signed [SUM_W-1:0] group_sum[0:GROUPS-1];
      reg signed [SMP_W-1:0] out_reg;
      wire signed [SUM_W-1:0] total = group_reg[0] + group_reg[1] + group_reg[2] + group_reg[3];
      wire [SUM_W-OUT_SHIFT-SMP_W:0] total_top = total[SUM_W-1:OUT_SHIFT+SMP_W-1];

      integer i;
      integer d;

      always @(posedge clk) begin
        if (rst) begin
          for (i = 0; i < LENGTH; i = i + 1) begin
            line_reg[i] <= {SMP_W{1'b0}};
          end
        end else if (shift) begin
          for (i = 0; i < LENGTH - 1; i = i + 1) begin
            line_reg[i] <= line_reg[i+1];
          end
          line_reg[LENGTH-1] <= s_data[part*SMP_W+:SMP_W];
        end
      end

      // symmetric pre-add, index is the distance from the centre
      always @(posedge clk) begin
        pair_reg[0] <= {line_reg[MF_HALF][SMP_W-1], line_reg[MF_HALF]};
        for (d = 1; d <= MF_HALF; d = d + 1) begin
          pair_reg[d] <= {line_reg[MF_HALF-d][SMP_W-1], line_reg[MF_HALF-d]} +
              {line_reg[MF_HALF+d][SMP_W-1], line_reg[MF_HALF+d]};
        end
      end

      always @(posedge clk) begin
        for (d = 0; d <= MF_HALF; d = d + 1) begin
          prod_reg[d] <= pair_reg[d] * $signed(MF_COEF[d*MF_COEF_W+:MF_COEF_W]);
        end
      end

      // adder tree, the rounding constant is in group 0
      always @(*) begin
        for (i = 0; i < GROUPS; i = i + 1) begin
          group_sum[i] = (i == 0) ? $signed(OUT_ROUND) : {SUM_W{1'b0}};
          for (d = i; d <= MF_HALF; d = d + GROUPS) begin
            group_sum[i] = group_sum[i] + {{(SUM_W - PROD_W) {prod_reg[d][PROD_W-1]}}, prod_reg[d]};
          end
        end
      end

      always @(posedge clk) begin
        for (i = 0; i < GROUPS; i = i + 1) begin
          group_reg[i] <= group_sum[i];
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
