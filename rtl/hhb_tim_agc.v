`include "hhb_defs.vh"

module hhb_tim_agc #(
    parameter integer MEASURE = 8,
    parameter integer DELAY   = 8
) (
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    input  wire        s_valid,
    input  wire        s_ontime,
    input  wire [31:0] s_data,
    input  wire [15:0] agc_k,
    input  wire [15:0] target,
    input  wire [15:0] floor_power,
    output wire        m_valid,
    output wire        m_ontime,
    output wire [31:0] m_data,
    output wire        scale_busy
);

  `include "gen/hhb_tim_agc_tables.vh"

  localparam integer SMP_W = 16;
  localparam integer GAIN_W = 20;
  localparam integer GAIN_SHIFT = 12;
  localparam [GAIN_W-1:0] GAIN_MIN = 20'h00100;
  localparam [GAIN_W-1:0] GAIN_MAX = 20'hfffff;
  localparam integer SCALED_W = SMP_W + GAIN_W + 1;
  localparam [SCALED_W-1:0] SCALED_ROUND = 1 << (GAIN_SHIFT - 1);
  localparam integer SQUARE_W = 2 * SMP_W;
  localparam integer POWER_W = SQUARE_W;
  localparam integer POWER_SHIFT = 14;
  localparam integer FLOOR_SHIFT = 6;
  localparam integer ERROR_W = 19;
  localparam integer NORM_PROD_W = ERROR_W + 16;
  localparam integer NORM_SHIFT = 14;
  localparam integer NORM_W = 21;
  localparam integer GAIN_PROD_W = NORM_W + GAIN_W;
  localparam integer STEP_SHIFT = 16;
  localparam integer STEP_W = 26;
  localparam integer FIFO_DEPTH = 16;

  // symbol schedule, the on-time input of symbol s is counted as s + 1
  localparam integer LEAD = `HHB_REPLAY_LEAD;
  localparam integer START = LEAD + MEASURE + DELAY;
  localparam integer COUNT_W = 6;
  localparam integer FIRST_COUNT = LEAD + 1;
  localparam integer LAST_COUNT = LEAD + MEASURE;
  localparam integer START_COUNT = START + 1;
  localparam integer UPDATE_COUNT = START + DELAY + 2;
  localparam [COUNT_W-1:0] WINDOW_FIRST = FIRST_COUNT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] WINDOW_LAST = LAST_COUNT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] START_AT = START_COUNT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] UPDATE_AT = UPDATE_COUNT[COUNT_W-1:0];

  // start gain arithmetic
  localparam integer LEVEL_W = POWER_W - FLOOR_SHIFT;
  localparam integer SUM_W = LEVEL_W + 3;
  localparam integer EXP_W = 5;
  localparam integer TARGET_EXP_W = 4;
  localparam integer LOG_W = EXP_W + 4;
  localparam integer INDEX_W = 10;
  localparam [INDEX_W-1:0] INDEX_OFFSET = 10'd560;
  localparam integer WIDE_W = AGC_EXP_W + 11;

  // gain changes queued until they are due
  wire step_valid;
  wire [STEP_W-1:0] step_data;
  wire step_push;
  wire [STEP_W-1:0] step_push_data;
  wire step_pop;
  // verilator lint_off UNUSEDSIGNAL
  // the queue holds at most DELAY + 1 changes, the checker watches its level
  wire step_in_ready;
  wire [4:0] step_level;
  // verilator lint_on UNUSEDSIGNAL

  hhb_fifo #(
      .WIDTH  (STEP_W),
      .DEPTH  (FIFO_DEPTH),
      .LEVEL_W(5)
  ) u_step_fifo (
      .clk    (clk),
      .rst    (rst || clear),
      .s_valid(step_push),
      .s_ready(step_in_ready),
      .s_data (step_push_data),
      .m_valid(step_valid),
      .m_ready(step_pop),
      .m_data (step_data),
      .level  (step_level)
  );

  // gain schedule
  // zero gain before the start gain, the detector error is held until its window is all gained
  reg [GAIN_W-1:0] gain_reg;
  reg [COUNT_W-1:0] ontime_count_reg;
  reg [GAIN_W-1:0] start_gain_reg;
  wire ontime_in = s_valid && s_ontime;
  wire start_due = ontime_in && (ontime_count_reg == START_AT);
  wire due = ontime_in && (ontime_count_reg == UPDATE_AT);
  wire in_window = (ontime_count_reg >= WINDOW_FIRST) && (ontime_count_reg <= WINDOW_LAST);
  wire tracking = (ontime_count_reg >= START_AT);
  wire [STEP_W:0] gain_sum = {{(STEP_W - GAIN_W + 1) {1'b0}}, gain_reg} + {step_data[STEP_W-1], step_data};
  wire gain_low = gain_sum[STEP_W] || (gain_sum[STEP_W-1:8] == {(STEP_W - 8) {1'b0}});
  wire gain_high = !gain_sum[STEP_W] && (gain_sum[STEP_W-1:GAIN_W] != {(STEP_W - GAIN_W) {1'b0}});

  assign step_pop = due && step_valid;

  always @(posedge clk) begin
    if (rst || clear) begin
      gain_reg <= {GAIN_W{1'b0}};
      ontime_count_reg <= {COUNT_W{1'b0}};
    end else if (ontime_in) begin
      if (ontime_count_reg != UPDATE_AT) begin
        ontime_count_reg <= ontime_count_reg + 1'b1;
      end
      if (start_due) begin
        gain_reg <= start_gain_reg;
      end else if (due) begin
        if (gain_low) begin
          gain_reg <= GAIN_MIN;
        end else if (gain_high) begin
          gain_reg <= GAIN_MAX;
        end else begin
          gain_reg <= gain_sum[GAIN_W-1:0];
        end
      end
    end
  end

  // stage 1: input capture
  reg a_valid_reg;
  reg a_ontime_reg;
  reg a_measure_reg;
  reg a_window_reg;
  reg signed [SMP_W-1:0] a_i_reg;
  reg signed [SMP_W-1:0] a_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
    end
    a_ontime_reg <= s_ontime;
    a_measure_reg <= s_ontime && tracking;
    a_window_reg <= s_ontime && in_window;
    a_i_reg <= s_data[SMP_W-1:0];
    a_q_reg <= s_data[2*SMP_W-1:SMP_W];
  end

  // stage 2: scaling
  reg b_valid_reg;
  reg b_ontime_reg;
  reg b_measure_reg;
  reg b_window_reg;
  reg signed [SCALED_W-1:0] b_i_reg;
  reg signed [SCALED_W-1:0] b_q_reg;
  reg signed [SMP_W-1:0] b_raw_i_reg;
  reg signed [SMP_W-1:0] b_raw_q_reg;
  reg [GAIN_W-1:0] b_gain_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
    b_ontime_reg <= a_ontime_reg;
    b_measure_reg <= a_measure_reg;
    b_window_reg <= a_window_reg;
    b_i_reg <= a_i_reg * $signed({1'b0, gain_reg});
    b_q_reg <= a_q_reg * $signed({1'b0, gain_reg});
    b_raw_i_reg <= a_i_reg;
    b_raw_q_reg <= a_q_reg;
    b_gain_reg <= gain_reg;
  end

  // one squarer per component serves the unscaled input in stage 3 and the scaled one in stage 4,
  // which never meet because on-time inputs are at least two clocks apart
  reg c_valid_reg;
  reg c_ontime_reg;
  reg c_measure_reg;
  reg c_window_reg;
  reg signed [SMP_W-1:0] c_i_reg;
  reg signed [SMP_W-1:0] c_q_reg;
  reg [SQUARE_W-1:0] c_ii_reg;
  reg [SQUARE_W-1:0] c_qq_reg;
  reg [GAIN_W-1:0] c_gain_reg;
  wire scaled_turn = c_valid_reg && c_ontime_reg;
  wire signed [SMP_W-1:0] square_i = scaled_turn ? c_i_reg : b_raw_i_reg;
  wire signed [SMP_W-1:0] square_q = scaled_turn ? c_q_reg : b_raw_q_reg;
  wire signed [SQUARE_W-1:0] square_ii = square_i * square_i;
  wire signed [SQUARE_W-1:0] square_qq = square_q * square_q;

  // stage 3: detector input and unscaled power products
  always @(posedge clk) begin
    if (rst || clear) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
    c_ontime_reg <= b_ontime_reg;
    c_measure_reg <= b_measure_reg;
    c_window_reg <= b_window_reg;
    c_i_reg <= sat_scaled(b_i_reg);
    c_q_reg <= sat_scaled(b_q_reg);
    c_ii_reg <= square_ii[SQUARE_W-1:0];
    c_qq_reg <= square_qq[SQUARE_W-1:0];
    c_gain_reg <= b_gain_reg;
  end

  // verilator lint_off UNUSEDSIGNAL
  // the floor compares whole units of its own LSB
  wire [POWER_W-1:0] input_power = c_ii_reg + c_qq_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [POWER_W-FLOOR_SHIFT-1:0] c_input_power = input_power[POWER_W-1:FLOOR_SHIFT];

  // the detector input leaves from stage 2, stage 3 only feeds the power path
  assign m_valid = b_valid_reg;
  assign m_ontime = b_ontime_reg;
  assign m_data = {sat_scaled(b_q_reg), sat_scaled(b_i_reg)};
  assign scale_busy = a_valid_reg || b_valid_reg;

  // start gain from the unscaled power of the measured symbols
  reg [SUM_W-1:0] level_sum_reg;
  wire level_add = c_valid_reg && c_window_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      level_sum_reg <= {SUM_W{1'b0}};
    end else if (level_add) begin
      level_sum_reg <= level_sum_reg + {{(SUM_W - LEVEL_W) {1'b0}}, c_input_power};
    end
  end

  // leading ones
  reg [SUM_W-1:0] level_reg;
  reg [EXP_W-1:0] level_exp_reg;
  reg [SMP_W-1:0] target_reg;
  reg [TARGET_EXP_W-1:0] target_exp_reg;

  always @(posedge clk) begin
    level_reg <= level_sum_reg;
    level_exp_reg <= level_exponent(level_sum_reg);
    target_reg <= target;
    target_exp_reg <= target_exponent(target);
  end

  // logarithms, 16 units per octave
  // verilator lint_off UNUSEDSIGNAL
  // only the four bits below the leading one are used
  wire [SUM_W+3:0] level_norm = {level_reg, 4'b0000} >> level_exp_reg;
  wire [SMP_W+3:0] target_norm = {target_reg, 4'b0000} >> target_exp_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg  [LOG_W-1:0] level_log_reg;
  reg  [LOG_W-1:0] target_log_reg;

  always @(posedge clk) begin
    level_log_reg  <= {level_exp_reg, 4'b0000} + {5'd0, log_fraction(level_norm[3:0])};
    target_log_reg <= {1'b0, target_exp_reg, 4'b0000} + {5'd0, log_fraction(target_norm[3:0])};
  end

  // gain exponent, 32 units per octave
  reg [INDEX_W-1:0] index_reg;

  always @(posedge clk) begin
    index_reg <= {1'b0, target_log_reg} - {1'b0, level_log_reg} + INDEX_OFFSET;
  end

  // antilogarithm and clamp
  wire [EXP_W-1:0] index_octave = index_reg[INDEX_W-1:EXP_W];
  wire [EXP_W-1:0] index_step = index_reg[EXP_W-1:0];
  wire [AGC_EXP_W-1:0] mantissa = AGC_EXP[index_step*AGC_EXP_W+:AGC_EXP_W];
  wire [WIDE_W-1:0] mantissa_wide = {{(WIDE_W - AGC_EXP_W) {1'b0}}, mantissa};
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the floor
  wire [WIDE_W-1:0] shifted = mantissa_wide << (index_octave - 5'd8);
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (index_octave < 5'd8) begin
      start_gain_reg <= GAIN_MIN;
    end else if (index_octave >= 5'd20) begin
      start_gain_reg <= GAIN_MAX;
    end else begin
      start_gain_reg <= shifted[WIDE_W-1:WIDE_W-GAIN_W];
    end
  end

  // stage 4: scaled power products and hold decision
  reg d_valid_reg;
  reg d_hold_reg;
  reg [SQUARE_W-1:0] d_ii_reg;
  reg [SQUARE_W-1:0] d_qq_reg;
  reg [GAIN_W-1:0] d_gain_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg && c_measure_reg;
    end
    d_hold_reg <= c_input_power < {{(POWER_W - FLOOR_SHIFT - 16) {1'b0}}, floor_power};
    d_ii_reg   <= square_ii[SQUARE_W-1:0];
    d_qq_reg   <= square_qq[SQUARE_W-1:0];
    d_gain_reg <= c_gain_reg;
  end

  // stage 5: scaled power
  reg e_valid_reg;
  reg e_hold_reg;
  reg [POWER_W-POWER_SHIFT-1:0] e_power_reg;
  localparam [POWER_W-1:0] POWER_ROUND = 1 << (POWER_SHIFT - 1);
  reg  [ GAIN_W-1:0] e_gain_reg;
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  wire [POWER_W-1:0] power_sum = d_ii_reg + d_qq_reg + POWER_ROUND;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (rst || clear) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
    e_hold_reg  <= d_hold_reg;
    e_power_reg <= power_sum[POWER_W-1:POWER_SHIFT];
    e_gain_reg  <= d_gain_reg;
  end

  // stage 6: power error
  reg f_valid_reg;
  reg f_hold_reg;
  reg signed [ERROR_W-1:0] f_error_reg;
  reg [GAIN_W-1:0] f_gain_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      f_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= e_valid_reg;
    end
    f_hold_reg  <= e_hold_reg;
    f_error_reg <= $signed({{(ERROR_W - 16) {1'b0}}, target}) - $signed({1'b0, e_power_reg});
    f_gain_reg  <= e_gain_reg;
  end

  // one multiplier takes the error times the loop gain in stage 7 and the gain times the
  // normalized error in stage 8, adjacent clocks of one symbol, each from registers
  // the rounded quotient is the floored one plus bit 13 of the product, so stage 8 multiplies
  // the floored quotient and stage 9 adds the gain once more where that bit is set; a positive
  // error is at most the 16-bit target, so the quotient never wraps
  reg g_valid_reg;
  reg g_hold_reg;
  reg signed [NORM_PROD_W-1:0] g_norm_prod_reg;
  reg [GAIN_W-1:0] g_gain_reg;
  wire signed [NORM_W-1:0] norm_floor = g_norm_prod_reg[NORM_PROD_W-1:NORM_SHIFT];
  wire norm_carry = g_norm_prod_reg[NORM_SHIFT-1];
  wire signed [NORM_W-1:0] loop_factor = g_valid_reg ? norm_floor :
      {{(NORM_W - ERROR_W) {f_error_reg[ERROR_W-1]}}, f_error_reg};
  wire [GAIN_W-1:0] loop_scale = g_valid_reg ? g_gain_reg : {{(GAIN_W - 16) {1'b0}}, agc_k};
  wire signed [GAIN_PROD_W-1:0] loop_prod = loop_factor * $signed({1'b0, loop_scale});

  // stage 7: error times loop gain
  always @(posedge clk) begin
    if (rst || clear) begin
      g_valid_reg <= 1'b0;
    end else begin
      g_valid_reg <= f_valid_reg;
    end
    g_hold_reg <= f_hold_reg;
    g_norm_prod_reg <= loop_prod[NORM_PROD_W-1:0];
    g_gain_reg <= f_gain_reg;
  end

  // stage 8: gain times the floored normalized error, and the gain for its rounding carry
  reg h_valid_reg;
  reg h_hold_reg;
  reg signed [GAIN_PROD_W-1:0] h_prod_reg;
  reg [GAIN_W-1:0] h_carry_gain_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      h_valid_reg <= 1'b0;
    end else begin
      h_valid_reg <= g_valid_reg;
    end
    h_hold_reg <= g_hold_reg;
    h_prod_reg <= loop_prod;
    h_carry_gain_reg <= norm_carry ? g_gain_reg : {GAIN_W{1'b0}};
  end

  // stage 9: gain change
  localparam [GAIN_PROD_W-1:0] CHANGE_ROUND = 1 << (STEP_SHIFT - 1);
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  wire signed [GAIN_PROD_W-1:0] change_sum = h_prod_reg +
      $signed({{(GAIN_PROD_W - GAIN_W) {1'b0}}, h_carry_gain_reg}) + $signed(CHANGE_ROUND);
  // verilator lint_on UNUSEDSIGNAL

  assign step_push = h_valid_reg;
  assign step_push_data = h_hold_reg ? {STEP_W{1'b0}} :
      {change_sum[GAIN_PROD_W-1], change_sum[GAIN_PROD_W-1:STEP_SHIFT]};

  function automatic [EXP_W-1:0] level_exponent;
    input [SUM_W-1:0] value;
    integer bit_index;
    begin
      level_exponent = {EXP_W{1'b0}};
      for (bit_index = 1; bit_index < SUM_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          level_exponent = bit_index[EXP_W-1:0];
        end
      end
    end
  endfunction

  function automatic [TARGET_EXP_W-1:0] target_exponent;
    input [SMP_W-1:0] value;
    integer bit_index;
    begin
      target_exponent = {TARGET_EXP_W{1'b0}};
      for (bit_index = 1; bit_index < SMP_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          target_exponent = bit_index[TARGET_EXP_W-1:0];
        end
      end
    end
  endfunction

  function automatic [AGC_LOG_W-1:0] log_fraction;
    input [3:0] fraction;
    begin
      log_fraction = AGC_LOG[fraction*AGC_LOG_W+:AGC_LOG_W];
    end
  endfunction

  function automatic signed [SMP_W-1:0] sat_scaled;
    input signed [SCALED_W-1:0] value;
    reg signed [SCALED_W-1:0] rounded;
    reg [SCALED_W-GAIN_SHIFT-SMP_W:0] top;
    begin
      rounded = value + $signed(SCALED_ROUND);
      top = rounded[SCALED_W-1:GAIN_SHIFT+SMP_W-1];
      if (top == {(SCALED_W - GAIN_SHIFT - SMP_W + 1) {1'b0}} ||
          top == {(SCALED_W - GAIN_SHIFT - SMP_W + 1) {1'b1}}) begin
        sat_scaled = rounded[GAIN_SHIFT+SMP_W-1:GAIN_SHIFT];
      end else begin
        sat_scaled = {rounded[SCALED_W-1], {(SMP_W - 1) {!rounded[SCALED_W-1]}}};
      end
    end
  endfunction

endmodule
