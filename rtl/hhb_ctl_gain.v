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

  wire        tim_busy;
  wire        pll_busy;
  wire        agc_busy;
  wire [15:0] tim_k1_calc;
  wire [15:0] tim_k2_calc;
  wire [15:0] pll_k1_calc;
  wire [15:0] pll_k2_calc;
  wire [15:0] agc_k_calc;

  reg         running_reg;
  reg  [15:0] tim_k1_reg;
  reg  [15:0] tim_k2_reg;
  reg  [15:0] agc_k_reg;
  reg  [15:0] pll_k1_reg;
  reg  [15:0] pll_k2_reg;

  hhb_ctl_gain_pi #(
      .ENTRIES   (ENTRIES),
      .ROWS      (ROWS),
      .CORRECTION(TIM_CORRECTION),
      .USE_TARGET(1),
      .KD_SCALE  (TIM_KD_SCALE),
      .KD_FIXED  (0)
  ) u_tim (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .bnts   (tim_loop[15:0]),
      .damping(tim_loop[31:16]),
      .target (agc_target),
      .busy   (tim_busy),
      .k1     (tim_k1_calc),
      .k2     (tim_k2_calc)
  );

  hhb_ctl_gain_pi #(
      .ENTRIES   (ENTRIES),
      .ROWS      (ROWS),
      .CORRECTION(PLL_CORRECTION),
      .USE_TARGET(0),
      .KD_SCALE  (0),
      .KD_FIXED  (PLL_KD)
  ) u_pll (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .bnts   (pll_loop[15:0]),
      .damping(pll_loop[31:16]),
      .target (agc_target),
      .busy   (pll_busy),
      .k1     (pll_k1_calc),
      .k2     (pll_k2_calc)
  );

  hhb_ctl_gain_agc #(
      .ENTRIES   (ENTRIES),
      .CORRECTION(AGC_CORRECTION)
  ) u_agc (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .bnts  (agc_bnts),
      .target(agc_target),
      .busy  (agc_busy),
      .gain  (agc_k_calc)
  );

  wire engines_busy = tim_busy || pll_busy || agc_busy;

  assign busy   = running_reg;
  assign tim_k1 = tim_k1_reg;
  assign tim_k2 = tim_k2_reg;
  assign agc_k  = agc_k_reg;
  assign pll_k1 = pll_k1_reg;
  assign pll_k2 = pll_k2_reg;

  // publish all five gains in one cycle
  // The gains reset to those of the reset settings, because a job can be offered before the
  // calculation started by rst_n has ended.
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      tim_k1_reg  <= RESET_TIM_K1;
      tim_k2_reg  <= RESET_TIM_K2;
      agc_k_reg   <= RESET_AGC_K;
      pll_k1_reg  <= RESET_PLL_K1;
      pll_k2_reg  <= RESET_PLL_K2;
    end else if (start) begin
      running_reg <= 1'b1;
    end else if (running_reg && !engines_busy) begin
      running_reg <= 1'b0;
      tim_k1_reg  <= tim_k1_calc;
      tim_k2_reg  <= tim_k2_calc;
      agc_k_reg   <= agc_k_calc;
      pll_k1_reg  <= pll_k1_calc;
      pll_k2_reg  <= pll_k2_calc;
    end
  end

endmodule
