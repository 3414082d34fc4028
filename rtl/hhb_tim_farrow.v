module hhb_tim_farrow #(
    parameter integer SIDE_W = 24
) (
    input  wire              clk,
    input  wire              rst,
    input  wire [     255:0] s_window,
    input  wire [      15:0] s_mu,
    input  wire              s_valid,
    input  wire [SIDE_W-1:0] s_side,
    output wire              m_valid,
    output wire [      31:0] m_data,
    output wire [SIDE_W-1:0] m_side
);

  `include "gen/hhb_tim_farrow_coef.vh"

  localparam integer ORDER = 4;
  localparam integer SMP_W = 16;
  localparam integer PAIR_W = SMP_W + 1;
  localparam integer PROD_W = PAIR_W + FARROW_COEF_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer BRANCH_W = 20;
  localparam integer BRANCH_SHIFT = 11;
  localparam integer MU_W = 16;
  localparam integer SQUARE_W = MU_W - 1;
  localparam integer CUBE_W = MU_W - 2;
  localparam integer POWER_PROD_W = 2 * MU_W;
  localparam integer TERM_W = BRANCH_W + MU_W;
  localparam integer TOTAL_W = TERM_W + 2;
  localparam integer OUT_SHIFT = MU_W + 2;
  localparam integer LATENCY = 5;
  localparam [SUM_W-1:0] BRANCH_ROUND = 1 << (BRANCH_SHIFT - 1);
  localparam [TOTAL_W-1:0] OUT_ROUND = 1 << (OUT_SHIFT - 1);

  // valid and side delay line, entered one clock after the window
  reg [LATENCY-2:0] valid_pipe_reg;
  reg [SIDE_W-1:0] side_pipe_reg[0:LATENCY-2];
  integer side_stage;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {(LATENCY - 1) {1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-3:0], s_valid};
    end
  end

  always @(posedge clk) begin
    side_pipe_reg[0] <= s_side;
    for (side_stage = 1; side_stage < LATENCY - 1; side_stage = side_stage + 1) begin
      side_pipe_reg[side_stage] <= side_pipe_reg[side_stage-1];
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-2];
  assign m_side  = side_pipe_reg[LATENCY-2];

  // input registers, so that every pin of the hardened block ends at a flop
  reg [255:0] window_reg;
  reg [MU_W-1:0] mu_reg;

  always @(posedge clk) begin
    window_reg <= s_window;
    mu_reg <= s_mu;
  end

  // powers of t = mu - 1/2, floored to 16 fractional bits
  // the square is taken in the pre-add stage and the cube in the branch stage,
  // in time for the power terms
  wire signed [MU_W-1:0] t_in = {!mu_reg[MU_W-1], mu_reg[MU_W-2:0]};
  reg signed [MU_W-1:0] t_a_reg;
  reg signed [MU_W-1:0] t_b_reg;
  reg [SQUARE_W-1:0] square_a_reg;
  reg [SQUARE_W-1:0] square_b_reg;
  reg signed [CUBE_W-1:0] cube_reg;
  // verilator lint_off UNUSEDSIGNAL
  // the low halves are dropped by the floor, and the top bits only repeat the sign
  wire signed [POWER_PROD_W-1:0] square_prod = t_in * t_in;
  wire signed [POWER_PROD_W-1:0] cube_prod = $signed({1'b0, square_a_reg}) * t_a_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    t_a_reg <= t_in;
    t_b_reg <= t_a_reg;
    square_a_reg <= square_prod[MU_W+SQUARE_W-1:MU_W];
    square_b_reg <= square_a_reg;
    cube_reg <= cube_prod[MU_W+CUBE_W-1:MU_W];
  end

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      reg signed [SMP_W-1:0] newer;
      reg signed [SMP_W-1:0] older;
      reg signed [PAIR_W-1:0] pair_sum[0:FARROW_HALF-1];
      reg signed [PAIR_W-1:0] pair_diff[0:FARROW_HALF-1];
      reg signed [PAIR_W-1:0] pair_sum_reg[0:FARROW_HALF-1];
      reg signed [PAIR_W-1:0] pair_diff_reg[0:FARROW_HALF-1];
      reg signed [PROD_W-1:0] prod[0:ORDER-1][0:FARROW_HALF-1];
      reg signed [SUM_W-1:0] branch_sum[0:ORDER-1];
      reg signed [BRANCH_W-1:0] branch_reg[0:ORDER-1];
      reg signed [BRANCH_W-1:0] v0_reg;
      reg signed [TERM_W-1:0] term1_reg;
      reg signed [TERM_W-1:0] term2_reg;
      reg signed [TERM_W-1:0] term3_reg;
      reg signed [SMP_W-1:0] out_reg;

      integer pair;
      integer reg_pair;
      integer prod_branch;
      integer prod_tap;
      integer sum_branch;
      integer sum_tap;
      integer reg_branch;

      // pre-add about the window centre
      always @(*) begin
        for (pair = 0; pair < FARROW_HALF; pair = pair + 1) begin
          newer = window_reg[((FARROW_HALF+pair)*32)+(part*SMP_W)+:SMP_W];
          older = window_reg[((FARROW_HALF-1-pair)*32)+(part*SMP_W)+:SMP_W];
          pair_sum[pair] = {newer[SMP_W-1], newer} + {older[SMP_W-1], older};
          pair_diff[pair] = {newer[SMP_W-1], newer} - {older[SMP_W-1], older};
        end
      end

      always @(posedge clk) begin
        for (reg_pair = 0; reg_pair < FARROW_HALF; reg_pair = reg_pair + 1) begin
          pair_sum_reg[reg_pair]  <= pair_sum[reg_pair];
          pair_diff_reg[reg_pair] <= pair_diff[reg_pair];
        end
      end

      // branch products, sums for even branches and differences for odd ones
      always @(*) begin
        for (prod_branch = 0; prod_branch < ORDER; prod_branch = prod_branch + 1) begin
          for (prod_tap = 0; prod_tap < FARROW_HALF; prod_tap = prod_tap + 1) begin
            if (prod_branch % 2 == 0) begin
              prod[prod_branch][prod_tap] = pair_sum_reg[prod_tap] * $signed(
                  FARROW_COEF[((prod_branch*FARROW_HALF)+prod_tap)*FARROW_COEF_W+:FARROW_COEF_W]);
            end else begin
              prod[prod_branch][prod_tap] = pair_diff_reg[prod_tap] * $signed(
                  FARROW_COEF[((prod_branch*FARROW_HALF)+prod_tap)*FARROW_COEF_W+:FARROW_COEF_W]);
            end
          end
        end
      end

      // branch outputs
      always @(*) begin
        for (sum_branch = 0; sum_branch < ORDER; sum_branch = sum_branch + 1) begin
          branch_sum[sum_branch] = $signed(BRANCH_ROUND);
          for (sum_tap = 0; sum_tap < FARROW_HALF; sum_tap = sum_tap + 1) begin
            branch_sum[sum_branch] = branch_sum[sum_branch] +
                {{(SUM_W - PROD_W) {prod[sum_branch][sum_tap][PROD_W-1]}}, prod[sum_branch][sum_tap]};
          end
        end
      end

      always @(posedge clk) begin
        for (reg_branch = 0; reg_branch < ORDER; reg_branch = reg_branch + 1) begin
          branch_reg[reg_branch] <= sat_branch(branch_sum[reg_branch]);
        end
      end

      // power terms
      always @(posedge clk) begin
        v0_reg <= branch_reg[0];
        term1_reg <= branch_reg[1] * t_b_reg;
        term2_reg <= branch_reg[2] * $signed({1'b0, square_b_reg});
        term3_reg <= branch_reg[3] * cube_reg;
      end

      // one rounding for the whole polynomial
      wire signed [TOTAL_W-1:0] term0 = {
        {(TOTAL_W - BRANCH_W - MU_W) {v0_reg[BRANCH_W-1]}}, v0_reg, {MU_W{1'b0}}
      };
      wire signed [TOTAL_W-1:0] term1 = {{(TOTAL_W - TERM_W) {term1_reg[TERM_W-1]}}, term1_reg};
      wire signed [TOTAL_W-1:0] term2 = {{(TOTAL_W - TERM_W) {term2_reg[TERM_W-1]}}, term2_reg};
      wire signed [TOTAL_W-1:0] term3 = {{(TOTAL_W - TERM_W) {term3_reg[TERM_W-1]}}, term3_reg};
      wire signed [TOTAL_W-1:0] total = term0 + term1 + term2 + term3 + $signed(OUT_ROUND);

      always @(posedge clk) begin
        out_reg <= sat_out(total);
      end

      assign m_data[part*SMP_W+:SMP_W] = out_reg;
    end
  endgenerate

  // the rounding constant is already in the sum
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  function automatic signed [BRANCH_W-1:0] sat_branch;
    input signed [SUM_W-1:0] sum;
    reg signed [SUM_W-BRANCH_SHIFT-1:0] value;
    begin
      value = sum[SUM_W-1:BRANCH_SHIFT];
      if (value[SUM_W-BRANCH_SHIFT-1:BRANCH_W-1] == {(SUM_W - BRANCH_SHIFT - BRANCH_W + 1) {1'b0}} ||
          value[SUM_W-BRANCH_SHIFT-1:BRANCH_W-1] == {(SUM_W - BRANCH_SHIFT - BRANCH_W + 1) {1'b1}}) begin
        sat_branch = value[BRANCH_W-1:0];
      end else begin
        sat_branch = {value[SUM_W-BRANCH_SHIFT-1], {(BRANCH_W - 1) {!value[SUM_W-BRANCH_SHIFT-1]}}};
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  function automatic signed [SMP_W-1:0] sat_out;
    input signed [TOTAL_W-1:0] value;
    reg [TOTAL_W-OUT_SHIFT-SMP_W:0] top;
    begin
      top = value[TOTAL_W-1:OUT_SHIFT+SMP_W-1];
      if (top == {(TOTAL_W - OUT_SHIFT - SMP_W + 1) {1'b0}} ||
          top == {(TOTAL_W - OUT_SHIFT - SMP_W + 1) {1'b1}}) begin
        sat_out = value[OUT_SHIFT+SMP_W-1:OUT_SHIFT];
      end else begin
        sat_out = {value[TOTAL_W-1], {(SMP_W - 1) {!value[TOTAL_W-1]}}};
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endmodule
