module hhb_tim_ted #(
    parameter integer FIRST_SYMBOL = 26
) (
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

  // on-time inputs of the pass, symbol s is on-time input s + 1
  localparam integer FIRST_COUNT = FIRST_SYMBOL + 1;
  localparam integer COUNT_W = $clog2(FIRST_COUNT + 1);
  localparam [COUNT_W-1:0] FIRST_AT = FIRST_COUNT[COUNT_W-1:0];

  `include "gen/hhb_tim_prefilter_coef.vh"

  localparam integer PF_SUM_W = SMP_W + 1;
  localparam integer PF_PROD_W = PF_SUM_W + PREFILTER_COEF_W;
  localparam integer PF_ACC_W = PF_PROD_W + 2;
  localparam integer PF_SHIFT = 12;
  localparam signed [PF_ACC_W-1:0] PF_ROUND = 1 << (PF_SHIFT - 1);
  localparam signed [PF_ACC_W-PF_SHIFT-1:0] SMP_HI = (1 << (SMP_W - 1)) - 1;
  localparam signed [PF_ACC_W-PF_SHIFT-1:0] SMP_LO = -(1 << (SMP_W - 1));
  localparam signed [PREFILTER_COEF_W-1:0] PF_C0 = PREFILTER_COEF[0+:PREFILTER_COEF_W];
  localparam signed [PREFILTER_COEF_W-1:0] PF_C1 = PREFILTER_COEF[PREFILTER_COEF_W+:PREFILTER_COEF_W];
  localparam signed [PREFILTER_COEF_W-1:0] PF_C2 = PREFILTER_COEF[2*PREFILTER_COEF_W+:PREFILTER_COEF_W];
  localparam integer TAPS = 2 * PREFILTER_HALF + 1;

  // prefilter window and pre-adders, zero before the first input of the pass
  reg signed [SMP_W-1:0] win_i_reg[0:TAPS-2];
  reg signed [SMP_W-1:0] win_q_reg[0:TAPS-2];
  reg [1:0] fill_reg;
  reg pb_valid_reg;
  reg pb_ontime_reg;
  reg signed [PF_SUM_W-1:0] pb_outer_i_reg;
  reg signed [PF_SUM_W-1:0] pb_outer_q_reg;
  reg signed [PF_SUM_W-1:0] pb_inner_i_reg;
  reg signed [PF_SUM_W-1:0] pb_inner_q_reg;
  reg signed [PF_SUM_W-1:0] pb_centre_i_reg;
  reg signed [PF_SUM_W-1:0] pb_centre_q_reg;
  wire signed [SMP_W-1:0] new_i = s_data[SMP_W-1:0];
  wire signed [SMP_W-1:0] new_q = s_data[2*SMP_W-1:SMP_W];
  integer tap;

  always @(posedge clk) begin
    if (rst || clear) begin
      fill_reg <= 2'd0;
      pb_valid_reg <= 1'b0;
      for (tap = 0; tap < TAPS - 1; tap = tap + 1) begin
        win_i_reg[tap] <= {SMP_W{1'b0}};
        win_q_reg[tap] <= {SMP_W{1'b0}};
      end
    end else begin
      pb_valid_reg <= s_valid && (fill_reg == PREFILTER_HALF[1:0]);
      if (s_valid) begin
        if (fill_reg != PREFILTER_HALF[1:0]) fill_reg <= fill_reg + 1'b1;
        for (tap = 0; tap < TAPS - 2; tap = tap + 1) begin
          win_i_reg[tap] <= win_i_reg[tap+1];
          win_q_reg[tap] <= win_q_reg[tap+1];
        end
        win_i_reg[TAPS-2] <= new_i;
        win_q_reg[TAPS-2] <= new_q;
      end
    end
    if (s_valid) begin
      pb_ontime_reg   <= s_ontime;
      pb_outer_i_reg  <= pf_add(win_i_reg[0], new_i);
      pb_outer_q_reg  <= pf_add(win_q_reg[0], new_q);
      pb_inner_i_reg  <= pf_add(win_i_reg[1], win_i_reg[3]);
      pb_inner_q_reg  <= pf_add(win_q_reg[1], win_q_reg[3]);
      pb_centre_i_reg <= pf_add(win_i_reg[2], {SMP_W{1'b0}});
      pb_centre_q_reg <= pf_add(win_q_reg[2], {SMP_W{1'b0}});
    end
  end

  // prefilter products
  reg pc_valid_reg;
  reg pc_ontime_reg;
  reg signed [PF_PROD_W-1:0] pc_outer_i_reg;
  reg signed [PF_PROD_W-1:0] pc_outer_q_reg;
  reg signed [PF_PROD_W-1:0] pc_inner_i_reg;
  reg signed [PF_PROD_W-1:0] pc_inner_q_reg;
  reg signed [PF_PROD_W-1:0] pc_centre_i_reg;
  reg signed [PF_PROD_W-1:0] pc_centre_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      pc_valid_reg <= 1'b0;
    end else begin
      pc_valid_reg <= pb_valid_reg;
    end
    pc_ontime_reg   <= pb_ontime_reg;
    pc_outer_i_reg  <= pb_outer_i_reg * PF_C2;
    pc_outer_q_reg  <= pb_outer_q_reg * PF_C2;
    pc_inner_i_reg  <= pb_inner_i_reg * PF_C1;
    pc_inner_q_reg  <= pb_inner_q_reg * PF_C1;
    pc_centre_i_reg <= pb_centre_i_reg * PF_C0;
    pc_centre_q_reg <= pb_centre_q_reg * PF_C0;
  end

  // prefilter sum, rounding and saturation
  reg pf_valid_reg;
  reg pf_ontime_reg;
  reg signed [SMP_W-1:0] pf_i_reg;
  reg signed [SMP_W-1:0] pf_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      pf_valid_reg <= 1'b0;
    end else begin
      pf_valid_reg <= pc_valid_reg;
    end
    pf_ontime_reg <= pc_ontime_reg;
    pf_i_reg <= pf_round(pc_outer_i_reg, pc_inner_i_reg, pc_centre_i_reg);
    pf_q_reg <= pf_round(pc_outer_q_reg, pc_inner_q_reg, pc_centre_q_reg);
  end

  // history of on-time and midpoint inputs
  reg signed [SMP_W-1:0] last_i_reg;
  reg signed [SMP_W-1:0] last_q_reg;
  reg signed [SMP_W-1:0] mid_i_reg;
  reg signed [SMP_W-1:0] mid_q_reg;
  reg signed [PROD_W-1:0] last_mid_i_reg;
  reg signed [PROD_W-1:0] last_mid_q_reg;
  reg [COUNT_W-1:0] ontime_count_reg;
  wire in_valid = pf_valid_reg;
  wire in_ontime = pf_ontime_reg;
  wire signed [SMP_W-1:0] in_i = pf_i_reg;
  wire signed [SMP_W-1:0] in_q = pf_q_reg;
  wire seen = (ontime_count_reg != {COUNT_W{1'b0}});

  // the detector output is held at zero until its prefilter window holds only gained inputs,
  // because a window that straddles the gain start gives an error many times its normal size
  wire settled = (ontime_count_reg == FIRST_AT);

  always @(posedge clk) begin
    if (rst || clear) begin
      ontime_count_reg <= {COUNT_W{1'b0}};
    end else if (in_valid && in_ontime && !settled) begin
      ontime_count_reg <= ontime_count_reg + 1'b1;
    end
  end

  // one multiplier per component takes the previous on-time input times the midpoint at the
  // midpoint and the midpoint times the new on-time input at the on-time input
  wire signed [ SMP_W-1:0] factor_i = in_ontime ? mid_i_reg : last_i_reg;
  wire signed [ SMP_W-1:0] factor_q = in_ontime ? mid_q_reg : last_q_reg;
  wire signed [PROD_W-1:0] detector_i = factor_i * in_i;
  wire signed [PROD_W-1:0] detector_q = factor_q * in_q;

  always @(posedge clk) begin
    if (in_valid && in_ontime) begin
      last_i_reg <= in_i;
      last_q_reg <= in_q;
    end
    if (in_valid && !in_ontime) begin
      mid_i_reg <= in_i;
      mid_q_reg <= in_q;
      last_mid_i_reg <= detector_i;
      last_mid_q_reg <= detector_q;
    end
  end

  // stage 1: products with the new on-time input
  reg b_valid_reg;
  reg b_settled_reg;
  reg signed [PROD_W-1:0] b_last_i_reg;
  reg signed [PROD_W-1:0] b_last_q_reg;
  reg signed [PROD_W-1:0] b_new_i_reg;
  reg signed [PROD_W-1:0] b_new_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= in_valid && in_ontime && seen;
    end
    b_settled_reg <= settled;
    b_last_i_reg  <= last_mid_i_reg;
    b_last_q_reg  <= last_mid_q_reg;
    b_new_i_reg   <= detector_i;
    b_new_q_reg   <= detector_q;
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
    c_error_reg <= b_settled_reg ? error_sum[ERROR_SHIFT+ERROR_W-1:ERROR_SHIFT] : {ERROR_W{1'b0}};
  end

  // stage 3: loop gains, one multiplier takes K1 and then K2
  // the integral of symbol s is needed only by symbol s + 1, at least two clocks later
  reg d_valid_reg;
  reg int_valid_reg;
  reg signed [ERROR_W-1:0] d_error_reg;
  reg signed [GAIN_PROD_W-1:0] d_prop_reg;
  reg signed [GAIN_PROD_W-1:0] d_int_reg;
  wire signed [ERROR_W-1:0] gain_error = d_valid_reg ? d_error_reg : c_error_reg;
  wire [15:0] gain_factor = d_valid_reg ? k2 : k1;
  wire signed [GAIN_PROD_W-1:0] gain_prod = gain_error * $signed({1'b0, gain_factor});

  always @(posedge clk) begin
    if (rst || clear) begin
      d_valid_reg   <= 1'b0;
      int_valid_reg <= 1'b0;
    end else begin
      d_valid_reg   <= c_valid_reg;
      int_valid_reg <= d_valid_reg;
    end
    d_error_reg <= c_error_reg;
    d_prop_reg  <= gain_prod;
    d_int_reg   <= gain_prod;
  end

  // stage 4: PI output rounded to the step LSB and clamped
  // clamping after the rounding equals clamping before it, because the bound is on the grid
  reg e_valid_reg;
  reg signed [FINE_W-1:0] e_fine_reg;
  reg signed [INT_W-1:0] integral_reg;
  wire signed [GAIN_PROD_W:0] integral_sum = {{(GAIN_PROD_W - INT_W + 1) {integral_reg[INT_W-1]}}, integral_reg} +
      {d_int_reg[GAIN_PROD_W-1], d_int_reg};
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift, and the clamped value fits the correction width
  wire signed [RATE_W-1:0] rate_sum = {d_prop_reg[GAIN_PROD_W-1], d_prop_reg, {PROP_SHIFT{1'b0}}} +
      {{(RATE_W - INT_W) {integral_reg[INT_W-1]}}, integral_reg} + RATE_ROUND;
  wire signed [RATE_W-RATE_SHIFT-1:0] rate_shifted = rate_sum[RATE_W-1:RATE_SHIFT];
  wire signed [RATE_W-RATE_SHIFT-1:0] rate_clamped = (rate_shifted > FINE_HI) ? FINE_HI :
      (rate_shifted < FINE_LO) ? FINE_LO : rate_shifted;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (rst || clear) begin
      e_valid_reg  <= 1'b0;
      integral_reg <= {INT_W{1'b0}};
    end else begin
      e_valid_reg <= d_valid_reg;
      if (int_valid_reg) begin
        if (integral_sum > INT_HI) begin
          integral_reg <= INT_HI[INT_W-1:0];
        end else if (integral_sum < INT_LO) begin
          integral_reg <= INT_LO[INT_W-1:0];
        end else begin
          integral_reg <= integral_sum[INT_W-1:0];
        end
      end
    end
    e_fine_reg <= rate_clamped[FINE_W-1:0];
  end

  // stage 5: ratio times correction
  reg f_valid_reg;
  reg signed [CORR_W-1:0] f_corr_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= e_valid_reg;
    end
    f_corr_reg <= e_fine_reg * $signed({1'b0, ratio});
  end

  // stage 6: step
  // verilator lint_off UNUSEDSIGNAL
  // the correction is below half the step, and the low bits are dropped by the rounding shift
  wire [CORR_W-1:0] corr_sum = f_corr_reg + CORR_ROUND;
  // verilator lint_on UNUSEDSIGNAL
  wire [STEP_W-1:0] step_sum = {ratio, 2'b00} + corr_sum[CORR_SHIFT+STEP_W-1:CORR_SHIFT];
  // verilator lint_off UNUSEDSIGNAL
  // the read engine takes one step per symbol, the checker watches the level
  wire step_in_ready;
  wire [4:0] step_level;
  // verilator lint_on UNUSEDSIGNAL
  wire queued_valid;
  wire [STEP_W-1:0] queued_data;
  wire bypass = f_valid_reg && !queued_valid && m_step_ready;

  // a step goes straight to the read engine when nothing is queued
  hhb_fifo #(
      .WIDTH  (STEP_W),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(5)
  ) u_step_fifo (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(f_valid_reg && !bypass),
      .s_ready(step_in_ready),
      .s_data (step_sum),
      .m_valid(queued_valid),
      .m_ready(m_step_ready),
      .m_data (queued_data),
      .level  (step_level)
  );

  assign m_step_valid = queued_valid || f_valid_reg;
  assign m_step_data  = queued_valid ? queued_data : step_sum;

  // rate offset of the burst
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  wire [INT_W-1:0] offset_sum = integral_reg + OFFSET_ROUND;
  // verilator lint_on UNUSEDSIGNAL

  // the clamped integral rounds to 15 bits, so the 16-bit saturation is a sign extension
  assign rate = {offset_sum[INT_W-1], offset_sum[INT_W-1:OFFSET_SHIFT]};
  assign rate_busy = pb_valid_reg || pc_valid_reg || pf_valid_reg || b_valid_reg || c_valid_reg ||
      d_valid_reg || int_valid_reg;

  function automatic signed [PF_SUM_W-1:0] pf_add;
    input signed [SMP_W-1:0] a;
    input signed [SMP_W-1:0] b;
    begin
      pf_add = {a[SMP_W-1], a} + {b[SMP_W-1], b};
    end
  endfunction

  function automatic signed [SMP_W-1:0] pf_round;
    input signed [PF_PROD_W-1:0] outer;
    input signed [PF_PROD_W-1:0] inner;
    input signed [PF_PROD_W-1:0] centre;
    // verilator lint_off UNUSEDSIGNAL
    // the low bits are dropped by the rounding shift
    reg signed [PF_ACC_W-1:0] sum;
    // verilator lint_on UNUSEDSIGNAL
    reg signed [PF_ACC_W-PF_SHIFT-1:0] shifted;
    begin
      sum = {{2{outer[PF_PROD_W-1]}}, outer} + {{2{inner[PF_PROD_W-1]}}, inner} +
          {{2{centre[PF_PROD_W-1]}}, centre} + PF_ROUND;
      shifted = sum[PF_ACC_W-1:PF_SHIFT];
      pf_round = (shifted > SMP_HI) ? SMP_HI[SMP_W-1:0] : (shifted < SMP_LO) ? SMP_LO[SMP_W-1:0] :
          shifted[SMP_W-1:0];
    end
  endfunction

  function automatic signed [SUM_W-1:0] wide;
    input signed [PROD_W-1:0] value;
    begin
      wide = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

endmodule
