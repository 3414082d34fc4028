module hhb_tim_ted (
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    input  wire        s_valid,
    input  wire        s_ontime,
    input  wire [31:0] s_data,
    input  wire [15:0] k1,
    input  wire [15:0] k2,
    input  wire [23:0] ratio,
    output wire        m_step_valid,
    input  wire        m_step_ready,
    output wire [25:0] m_step_data,
    output wire [15:0] rate,
    output wire        rate_busy
);

  localparam integer SMP_W = 16;
  localparam integer PROD_W = 2 * SMP_W;
  localparam integer SUM_W = PROD_W + 3;
  localparam integer ERROR_SHIFT = 14;
  localparam [SUM_W-1:0] ERROR_ROUND = 1 << (ERROR_SHIFT - 1);
  localparam integer ERROR_W = 20;
  localparam integer GAIN_PROD_W = ERROR_W + 17;
  localparam integer PROP_SHIFT = 6;
  localparam integer INT_W = 33;
  localparam integer RATE_W = 44;
  localparam signed [GAIN_PROD_W:0] INT_HI = 38'sd1374389535;
  localparam signed [GAIN_PROD_W:0] INT_LO = -38'sd1374389535;
  localparam signed [RATE_W-1:0] RATE_ROUND = 44'sd8192;
  localparam signed [RATE_W-15:0] FINE_HI = 30'sd8388608;
  localparam signed [RATE_W-15:0] FINE_LO = -30'sd8388608;
  localparam integer RATE_SHIFT = 14;
  localparam integer FINE_W = 25;
  localparam integer RATIO_W = 24;
  localparam integer CORR_W = FINE_W + RATIO_W + 1;
  localparam integer CORR_SHIFT = 22;
  localparam [CORR_W-1:0] CORR_ROUND = 1 << (CORR_SHIFT - 1);
  localparam integer STEP_W = 26;
  localparam integer FIFO_DEPTH = 16;
  localparam integer OFFSET_SHIFT = 18;
  localparam [INT_W-1:0] OFFSET_ROUND = 1 << (OFFSET_SHIFT - 1);

  // history of on-time and midpoint inputs
  reg signed [SMP_W-1:0] last_i_reg;
  reg signed [SMP_W-1:0] last_q_reg;
  reg signed [SMP_W-1:0] mid_i_reg;
  reg signed [SMP_W-1:0] mid_q_reg;
  reg signed [PROD_W-1:0] last_mid_i_reg;
  reg signed [PROD_W-1:0] last_mid_q_reg;
  reg seen_reg;
  wire signed [SMP_W-1:0] in_i = s_data[SMP_W-1:0];
  wire signed [SMP_W-1:0] in_q = s_data[2*SMP_W-1:SMP_W];

  always @(posedge clk) begin
    if (rst || clear) begin
      seen_reg <= 1'b0;
    end else if (s_valid && s_ontime) begin
      seen_reg <= 1'b1;
    end
  end

  // the product of the previous on-time input and the midpoint is formed early
  always @(posedge clk) begin
    if (s_valid && s_ontime) begin
      last_i_reg <= in_i;
      last_q_reg <= in_q;
    end
    if (s_valid && !s_ontime) begin
      mid_i_reg <= in_i;
      mid_q_reg <= in_q;
      last_mid_i_reg <= last_i_reg * in_i;
      last_mid_q_reg <= last_q_reg * in_q;
    end
  end

  // stage 1: products with the new on-time input
  reg b_valid_reg;
  reg signed [PROD_W-1:0] b_last_i_reg;
  reg signed [PROD_W-1:0] b_last_q_reg;
  reg signed [PROD_W-1:0] b_new_i_reg;
  reg signed [PROD_W-1:0] b_new_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= s_valid && s_ontime && seen_reg;
    end
    b_last_i_reg <= last_mid_i_reg;
    b_last_q_reg <= last_mid_q_reg;
    b_new_i_reg  <= in_i * mid_i_reg;
    b_new_q_reg  <= in_q * mid_q_reg;
  end

  // stage 2: detector output
  reg c_valid_reg;
  reg signed [ERROR_W-1:0] c_error_reg;
  // verilator lint_off UNUSEDSIGNAL
  // the detector output never needs the top bit, and the low bits are dropped by the rounding shift
  wire signed [SUM_W-1:0] error_sum = wide(
      b_last_i_reg
  ) - wide(
      b_new_i_reg
  ) + wide(
      b_last_q_reg
  ) - wide(
      b_new_q_reg
  ) + $signed(
      ERROR_ROUND
  );
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (rst || clear) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
    c_error_reg <= error_sum[ERROR_SHIFT+ERROR_W-1:ERROR_SHIFT];
  end

  // stage 3: loop gains
  reg d_valid_reg;
  reg signed [GAIN_PROD_W-1:0] d_prop_reg;
  reg signed [GAIN_PROD_W-1:0] d_int_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
    end
    d_prop_reg <= c_error_reg * $signed({1'b0, k1});
    d_int_reg  <= c_error_reg * $signed({1'b0, k2});
  end

  // stage 4: PI output with the rounding constant of the step LSB, the integral alone is clamped
  reg e_valid_reg;
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  reg signed [RATE_W-1:0] e_sum_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg signed [INT_W-1:0] integral_reg;
  wire signed [GAIN_PROD_W:0] integral_sum = {{(GAIN_PROD_W - INT_W + 1) {integral_reg[INT_W-1]}}, integral_reg} +
      {d_int_reg[GAIN_PROD_W-1], d_int_reg};

  always @(posedge clk) begin
    if (rst || clear) begin
      e_valid_reg  <= 1'b0;
      integral_reg <= {INT_W{1'b0}};
    end else begin
      e_valid_reg <= d_valid_reg;
      if (d_valid_reg) begin
        if (integral_sum > INT_HI) begin
          integral_reg <= INT_HI[INT_W-1:0];
        end else if (integral_sum < INT_LO) begin
          integral_reg <= INT_LO[INT_W-1:0];
        end else begin
          integral_reg <= integral_sum[INT_W-1:0];
        end
      end
    end
    e_sum_reg <= {d_prop_reg[GAIN_PROD_W-1], d_prop_reg, {PROP_SHIFT{1'b0}}} + {{(RATE_W - INT_W) {integral_reg[INT_W-1]}}, integral_reg} +
        RATE_ROUND;
  end

  // stage 5: clamp at the step LSB, equal to clamping before the rounding because the bound is on the grid
  reg f_valid_reg;
  reg signed [FINE_W-1:0] f_fine_reg;
  wire signed [RATE_W-RATE_SHIFT-1:0] rate_shifted = e_sum_reg[RATE_W-1:RATE_SHIFT];
  // verilator lint_off UNUSEDSIGNAL
  // the clamped value fits in the step correction width
  wire signed [RATE_W-RATE_SHIFT-1:0] rate_clamped = (rate_shifted > FINE_HI) ? FINE_HI :
      (rate_shifted < FINE_LO) ? FINE_LO : rate_shifted;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (rst || clear) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= e_valid_reg;
    end
    f_fine_reg <= rate_clamped[FINE_W-1:0];
  end

  // stage 6: ratio times correction
  reg g_valid_reg;
  reg signed [CORR_W-1:0] g_corr_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      g_valid_reg <= 1'b0;
    end else begin
      g_valid_reg <= f_valid_reg;
    end
    g_corr_reg <= f_fine_reg * $signed({1'b0, ratio});
  end

  // stage 7: step
  // verilator lint_off UNUSEDSIGNAL
  // the correction is below half the step, and the low bits are dropped by the rounding shift
  wire [CORR_W-1:0] corr_sum = g_corr_reg + CORR_ROUND;
  // verilator lint_on UNUSEDSIGNAL
  wire [STEP_W-1:0] step_sum = {ratio, 2'b00} + corr_sum[CORR_SHIFT+STEP_W-1:CORR_SHIFT];
  // verilator lint_off UNUSEDSIGNAL
  // the read engine takes one step per symbol, the checker watches the level
  wire step_in_ready;
  wire [4:0] step_level;
  // verilator lint_on UNUSEDSIGNAL
  wire queued_valid;
  wire [STEP_W-1:0] queued_data;
  wire bypass = g_valid_reg && !queued_valid && m_step_ready;

  // a step goes straight to the read engine when nothing is queued
  hhb_fifo #(
      .WIDTH  (STEP_W),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(5)
  ) u_step_fifo (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(g_valid_reg && !bypass),
      .s_ready(step_in_ready),
      .s_data (step_sum),
      .m_valid(queued_valid),
      .m_ready(m_step_ready),
      .m_data (queued_data),
      .level  (step_level)
  );

  assign m_step_valid = queued_valid || g_valid_reg;
  assign m_step_data  = queued_valid ? queued_data : step_sum;

  // rate offset of the burst
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  wire [INT_W-1:0] offset_sum = integral_reg + OFFSET_ROUND;
  // verilator lint_on UNUSEDSIGNAL

  // the clamped integral rounds to 15 bits, so the 16-bit saturation is a sign extension
  assign rate = {offset_sum[INT_W-1], offset_sum[INT_W-1:OFFSET_SHIFT]};
  assign rate_busy = b_valid_reg || c_valid_reg || d_valid_reg;

  function automatic signed [SUM_W-1:0] wide;
    input signed [PROD_W-1:0] value;
    begin
      wide = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

endmodule
