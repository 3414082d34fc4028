module hhb_ctl_gain (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [31:0] tim_loop,
    input  wire [31:0] pll_loop,
    input  wire [15:0] agc_bnts,
    input  wire [15:0] agc_target,
    output wire        busy,
    output wire [15:0] tim_k1,
    output wire [15:0] tim_k2,
    output wire [15:0] agc_k,
    output wire [15:0] pll_k1,
    output wire [15:0] pll_k2
);

  `include "hhb_ctl_gain_table.vh"

  localparam integer ENTRIES = 32;
  localparam integer ROWS = 8;
  // Gardner slope 0.6093 T 2^-16 with LSB 2^-12, and the PLL phase detector gain 1
  localparam integer TIM_KD_SCALE = 2496;
  localparam integer PLL_KD = 4096;

  localparam integer A_W = 28;
  localparam integer B_W = 24;
  localparam integer N_W = 64;
  localparam integer D_W = 48;
  localparam integer Q_W = 24;
  localparam integer COUNT_W = 5;
  localparam integer AGC_RESULT_W = 34;

  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_TIM = 2'd1;
  localparam [1:0] PH_PLL = 2'd2;
  localparam [1:0] PH_AGC = 2'd3;

  reg  [        1:0] phase_reg;
  reg                launch_reg;
  reg  [       15:0] tim_k1_hold_reg;
  reg  [       15:0] tim_k2_hold_reg;
  reg  [       15:0] tim_k1_reg;
  reg  [       15:0] tim_k2_reg;
  reg  [       15:0] agc_k_reg;
  reg  [       15:0] pll_k1_reg;
  reg  [       15:0] pll_k2_reg;

  wire               pi_busy;
  wire [       15:0] pi_k1;
  wire [       15:0] pi_k2;
  wire               agc_busy;
  wire [       15:0] agc_k_calc;

  wire               pi_op_start;
  wire               pi_op_divide;
  wire [COUNT_W-1:0] pi_op_steps;
  wire [    A_W-1:0] pi_op_a;
  wire [    B_W-1:0] pi_op_b;
  wire [    N_W-1:0] pi_op_n;
  wire [    D_W-1:0] pi_op_d;
  wire               agc_op_start;
  wire               agc_op_divide;
  wire [COUNT_W-1:0] agc_op_steps;
  wire [    A_W-1:0] agc_op_a;
  wire [    B_W-1:0] agc_op_b;
  wire [    N_W-1:0] agc_op_n;
  wire [    D_W-1:0] agc_op_d;
  wire               op_done;
  wire [    N_W-1:0] op_result;

  wire               timing = (phase_reg == PH_TIM);
  wire               agc_phase = (phase_reg == PH_AGC);
  wire [       15:0] pi_bnts = timing ? tim_loop[15:0] : pll_loop[15:0];
  wire [       15:0] pi_damping = timing ? tim_loop[31:16] : pll_loop[31:16];

  hhb_ctl_gain_pi #(
      .ENTRIES       (ENTRIES),
      .ROWS          (ROWS),
      .TIM_CORRECTION(TIM_CORRECTION),
      .PLL_CORRECTION(PLL_CORRECTION),
      .TIM_KD_SCALE  (TIM_KD_SCALE),
      .PLL_KD        (PLL_KD),
      .A_W           (A_W),
      .B_W           (B_W),
      .N_W           (N_W),
      .D_W           (D_W),
      .COUNT_W       (COUNT_W)
  ) u_pi (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (launch_reg && !agc_phase),
      .timing   (timing),
      .bnts     (pi_bnts),
      .damping  (pi_damping),
      .target   (agc_target),
      .busy     (pi_busy),
      .k1       (pi_k1),
      .k2       (pi_k2),
      .op_start (pi_op_start),
      .op_divide(pi_op_divide),
      .op_steps (pi_op_steps),
      .op_a     (pi_op_a),
      .op_b     (pi_op_b),
      .op_n     (pi_op_n),
      .op_d     (pi_op_d),
      .op_done  (op_done && !agc_phase),
      .op_result(op_result)
  );

  hhb_ctl_gain_agc #(
      .ENTRIES   (ENTRIES),
      .CORRECTION(AGC_CORRECTION),
      .A_W       (A_W),
      .B_W       (B_W),
      .N_W       (N_W),
      .D_W       (D_W),
      .COUNT_W   (COUNT_W),
      .RESULT_W  (AGC_RESULT_W)
  ) u_agc (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (launch_reg && agc_phase),
      .cancel   (start),
      .bnts     (agc_bnts),
      .target   (agc_target),
      .busy     (agc_busy),
      .gain     (agc_k_calc),
      .op_start (agc_op_start),
      .op_divide(agc_op_divide),
      .op_steps (agc_op_steps),
      .op_a     (agc_op_a),
      .op_b     (agc_op_b),
      .op_n     (agc_op_n),
      .op_d     (agc_op_d),
      .op_done  (op_done && agc_phase),
      .op_result(op_result[AGC_RESULT_W-1:0])
  );

  hhb_ctl_muldiv #(
      .A_W    (A_W),
      .B_W    (B_W),
      .N_W    (N_W),
      .D_W    (D_W),
      .Q_W    (Q_W),
      .COUNT_W(COUNT_W)
  ) u_muldiv (
      .clk   (clk),
      .rst_n (rst_n),
      .start (agc_phase ? agc_op_start : pi_op_start),
      .divide(agc_phase ? agc_op_divide : pi_op_divide),
      .steps (agc_phase ? agc_op_steps : pi_op_steps),
      .mul_a (agc_phase ? agc_op_a : pi_op_a),
      .mul_b (agc_phase ? agc_op_b : pi_op_b),
      .div_n (agc_phase ? agc_op_n : pi_op_n),
      .div_d (agc_phase ? agc_op_d : pi_op_d),
      .done  (op_done),
      .result(op_result)
  );

  assign busy   = (phase_reg != PH_IDLE);
  assign tim_k1 = tim_k1_reg;
  assign tim_k2 = tim_k2_reg;
  assign agc_k  = agc_k_reg;
  assign pll_k1 = pll_k1_reg;
  assign pll_k2 = pll_k2_reg;

  // timing loop, PLL and AGC in turn, then all five gains in one cycle
  // The gains reset to those of the reset settings, because a job can be offered before the
  // calculation started by rst_n has ended.
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg       <= PH_IDLE;
      launch_reg      <= 1'b0;
      tim_k1_hold_reg <= 16'd0;
      tim_k2_hold_reg <= 16'd0;
      tim_k1_reg      <= RESET_TIM_K1;
      tim_k2_reg      <= RESET_TIM_K2;
      agc_k_reg       <= RESET_AGC_K;
      pll_k1_reg      <= RESET_PLL_K1;
      pll_k2_reg      <= RESET_PLL_K2;
    end else if (start) begin
      phase_reg  <= PH_TIM;
      launch_reg <= 1'b1;
    end else begin
      launch_reg <= 1'b0;
      if (!launch_reg) begin
        case (phase_reg)
          PH_TIM: begin
            if (!pi_busy) begin
              tim_k1_hold_reg <= pi_k1;
              tim_k2_hold_reg <= pi_k2;
              phase_reg       <= PH_PLL;
              launch_reg      <= 1'b1;
            end
          end
          PH_PLL: begin
            if (!pi_busy) begin
              phase_reg  <= PH_AGC;
              launch_reg <= 1'b1;
            end
          end
          PH_AGC: begin
            if (!agc_busy) begin
              phase_reg  <= PH_IDLE;
              tim_k1_reg <= tim_k1_hold_reg;
              tim_k2_reg <= tim_k2_hold_reg;
              agc_k_reg  <= agc_k_calc;
              pll_k1_reg <= pi_k1;
              pll_k2_reg <= pi_k2;
            end
          end
          default: begin
            phase_reg <= PH_IDLE;
          end
        endcase
      end
    end
  end

endmodule
