module hhb_tim_farrow #(
    parameter integer SIDE_W = 24
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_valid,
    input  wire [     255:0] s_window,
    input  wire [      15:0] s_mu,
    input  wire [SIDE_W-1:0] s_side,
    output wire              m_valid,
    output wire [      31:0] m_data,
    output wire [SIDE_W-1:0] m_side
);

  `include "gen/hhb_tim_farrow_coef.vh"

  localparam integer ORDER = 4;
  localparam integer HALF_TAPS = FARROW_TAPS / 2;
  localparam integer SMP_W = 16;
  localparam integer PROD_W = SMP_W + FARROW_COEF_W;
  localparam integer SUM_W = PROD_W + 3;
  localparam integer BRANCH_W = 22;
  localparam integer BRANCH_SHIFT = 14;
  localparam integer MU_W = 16;
  localparam integer HORNER_W = BRANCH_W + MU_W + 1;
  localparam integer OUT_SHIFT = 2;
  localparam integer LATENCY = 10;
  localparam integer MU_STAGES = 7;
  localparam [SUM_W-1:0] BRANCH_ROUND = 1 << (BRANCH_SHIFT - 1);
  localparam [HORNER_W-1:0] HORNER_ROUND = 1 << (MU_W - 1);
  localparam [BRANCH_W-1:0] OUT_ROUND = 1 << (OUT_SHIFT - 1);

  // valid and side delay line
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [SIDE_W-1:0] side_pipe_reg[0:LATENCY-1];
  reg [MU_W-1:0] mu_pipe_reg[0:MU_STAGES-1];
  integer side_stage;
  integer mu_stage;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    side_pipe_reg[0] <= s_side;
    for (side_stage = 1; side_stage < LATENCY; side_stage = side_stage + 1) begin
      side_pipe_reg[side_stage] <= side_pipe_reg[side_stage-1];
    end
  end

  always @(posedge clk) begin
    mu_pipe_reg[0] <= s_mu;
    for (mu_stage = 1; mu_stage < MU_STAGES; mu_stage = mu_stage + 1) begin
      mu_pipe_reg[mu_stage] <= mu_pipe_reg[mu_stage-1];
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_side  = side_pipe_reg[LATENCY-1];

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      reg signed [PROD_W-1:0] prod_reg[0:ORDER-1][0:FARROW_TAPS-1];
      reg signed [SUM_W-1:0] half_reg[0:ORDER-1][0:1];
      reg signed [BRANCH_W-1:0] branch_reg[0:ORDER-1];
      reg signed [BRANCH_W-1:0] v0_pipe_reg[0:4];
      reg signed [BRANCH_W-1:0] v1_pipe_reg[0:2];
      reg signed [BRANCH_W-1:0] v2_pipe_reg;
      reg signed [HORNER_W-1:0] mul3_reg;
      reg signed [BRANCH_W-1:0] acc2_reg;
      reg signed [HORNER_W-1:0] mul2_reg;
      reg signed [BRANCH_W-1:0] acc1_reg;
      reg signed [HORNER_W-1:0] mul1_reg;
      reg signed [BRANCH_W-1:0] acc0_reg;
      reg signed [SMP_W-1:0] out_reg;
      reg signed [SUM_W-1:0] half_sum[0:ORDER-1][0:1];

      integer prod_branch;
      integer prod_tap;
      integer half_branch;
      integer half_tap;
      integer reg_branch;
      integer out_branch;
      integer delay_stage;

      // stage 1: branch products, the token register holds the window
      always @(posedge clk) begin
        for (prod_branch = 0; prod_branch < ORDER; prod_branch = prod_branch + 1) begin
          for (prod_tap = 0; prod_tap < FARROW_TAPS; prod_tap = prod_tap + 1) begin
            prod_reg[prod_branch][prod_tap] <=
                $signed(s_window[(prod_tap*32)+(part*SMP_W)+:SMP_W]) * $signed(
                FARROW_COEF[((prod_branch*FARROW_TAPS)+prod_tap)*FARROW_COEF_W+:FARROW_COEF_W]);
          end
        end
      end

      // stage 2: half sums
      always @(*) begin
        for (half_branch = 0; half_branch < ORDER; half_branch = half_branch + 1) begin
          half_sum[half_branch][0] = {SUM_W{1'b0}};
          half_sum[half_branch][1] = {SUM_W{1'b0}};
          for (half_tap = 0; half_tap < HALF_TAPS; half_tap = half_tap + 1) begin
            half_sum[half_branch][0] = half_sum[half_branch][0] + {{(SUM_W - PROD_W) {prod_reg[half_branch][half_tap][PROD_W-1]}},
                                               prod_reg[half_branch][half_tap]};
            half_sum[half_branch][1] = half_sum[half_branch][1] +
                {{(SUM_W - PROD_W) {prod_reg[half_branch][half_tap+HALF_TAPS][PROD_W-1]}}, prod_reg[half_branch][half_tap+HALF_TAPS]};
          end
        end
      end

      always @(posedge clk) begin
        for (reg_branch = 0; reg_branch < ORDER; reg_branch = reg_branch + 1) begin
          half_reg[reg_branch][0] <= half_sum[reg_branch][0];
          half_reg[reg_branch][1] <= half_sum[reg_branch][1] + $signed(BRANCH_ROUND);
        end
      end

      // stage 3: branch outputs
      always @(posedge clk) begin
        for (out_branch = 0; out_branch < ORDER; out_branch = out_branch + 1) begin
          branch_reg[out_branch] <= sat_branch(half_reg[out_branch][0] + half_reg[out_branch][1]);
        end
      end

      // branch delay lines for Horner
      always @(posedge clk) begin
        v2_pipe_reg <= branch_reg[2];
        v1_pipe_reg[0] <= branch_reg[1];
        v0_pipe_reg[0] <= branch_reg[0];
        for (delay_stage = 1; delay_stage < 3; delay_stage = delay_stage + 1) begin
          v1_pipe_reg[delay_stage] <= v1_pipe_reg[delay_stage-1];
        end
        for (delay_stage = 1; delay_stage < 5; delay_stage = delay_stage + 1) begin
          v0_pipe_reg[delay_stage] <= v0_pipe_reg[delay_stage-1];
        end
      end

      // stages 4 to 9: Horner in mu
      always @(posedge clk) begin
        mul3_reg <= branch_reg[3] * $signed({1'b0, mu_pipe_reg[2]});
        acc2_reg <= horner_add(v2_pipe_reg, mul3_reg);
        mul2_reg <= acc2_reg * $signed({1'b0, mu_pipe_reg[4]});
        acc1_reg <= horner_add(v1_pipe_reg[2], mul2_reg);
        mul1_reg <= acc1_reg * $signed({1'b0, mu_pipe_reg[6]});
        acc0_reg <= horner_add(v0_pipe_reg[4], mul1_reg);
        out_reg  <= sat_out(acc0_reg);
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

  // the branch is added above the rounding position, so one carry-save sum does both
  // verilator lint_off UNUSEDSIGNAL
  function automatic signed [BRANCH_W-1:0] horner_add;
    input signed [BRANCH_W-1:0] branch;
    input signed [HORNER_W-1:0] product;
    reg signed [HORNER_W:0] total;
    reg signed [HORNER_W-MU_W:0] value;
    begin
      total = {product[HORNER_W-1], product} + $signed({1'b0, HORNER_ROUND}) +
          {{(HORNER_W - MU_W - BRANCH_W + 1) {branch[BRANCH_W-1]}}, branch, {MU_W{1'b0}}};
      value = total[HORNER_W:MU_W];
      if (value[HORNER_W-MU_W:BRANCH_W-1] == {(HORNER_W - MU_W - BRANCH_W + 2) {1'b0}} ||
          value[HORNER_W-MU_W:BRANCH_W-1] == {(HORNER_W - MU_W - BRANCH_W + 2) {1'b1}}) begin
        horner_add = value[BRANCH_W-1:0];
      end else begin
        horner_add = {value[HORNER_W-MU_W], {(BRANCH_W - 1) {!value[HORNER_W-MU_W]}}};
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic signed [SMP_W-1:0] sat_out;
    input signed [BRANCH_W-1:0] value;
    reg signed [BRANCH_W-1:0] rounded;
    reg signed [BRANCH_W-OUT_SHIFT:0] shifted;
    begin
      rounded = value + $signed(OUT_ROUND);
      // an overflow of the rounding add is only possible at the positive limit
      shifted = (!value[BRANCH_W-1] && rounded[BRANCH_W-1]) ?
          {1'b0, {(BRANCH_W - OUT_SHIFT) {1'b1}}} :
          {rounded[BRANCH_W-1], rounded[BRANCH_W-1:OUT_SHIFT]};
      if (shifted[BRANCH_W-OUT_SHIFT:SMP_W-1] == {(BRANCH_W - OUT_SHIFT - SMP_W + 2) {1'b0}} ||
          shifted[BRANCH_W-OUT_SHIFT:SMP_W-1] == {(BRANCH_W - OUT_SHIFT - SMP_W + 2) {1'b1}}) begin
        sat_out = shifted[SMP_W-1:0];
      end else begin
        sat_out = {shifted[BRANCH_W-OUT_SHIFT], {(SMP_W - 1) {!shifted[BRANCH_W-OUT_SHIFT]}}};
      end
    end
  endfunction

endmodule
