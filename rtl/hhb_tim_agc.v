module hhb_tim_agc #(
    parameter integer DELAY = 8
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

  localparam integer SMP_W = 16;
  localparam integer GAIN_W = 20;
  localparam integer GAIN_SHIFT = 12;
  localparam [GAIN_W-1:0] GAIN_INIT = 20'h20000;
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
  localparam integer COUNT_W = 5;
  localparam integer UPDATE_AT = DELAY + 2;
  localparam [COUNT_W-1:0] UPDATE_START = UPDATE_AT[COUNT_W-1:0];
  localparam integer FIFO_DEPTH = 16;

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

  // gain update at each on-time input
  reg [GAIN_W-1:0] gain_reg;
  reg [COUNT_W-1:0] ontime_count_reg;
  wire due = s_valid && s_ontime && (ontime_count_reg == UPDATE_START);
  wire [STEP_W:0] gain_sum = {{(STEP_W - GAIN_W + 1) {1'b0}}, gain_reg} + {step_data[STEP_W-1], step_data};
  wire gain_low = gain_sum[STEP_W] || (gain_sum[STEP_W-1:8] == {(STEP_W - 8) {1'b0}});
  wire gain_high = !gain_sum[STEP_W] && (gain_sum[STEP_W-1:GAIN_W] != {(STEP_W - GAIN_W) {1'b0}});

  assign step_pop = due && step_valid;

  always @(posedge clk) begin
    if (rst || clear) begin
      gain_reg <= GAIN_INIT;
      ontime_count_reg <= {COUNT_W{1'b0}};
    end else if (s_valid && s_ontime) begin
      if (ontime_count_reg != UPDATE_START) begin
        ontime_count_reg <= ontime_count_reg + 1'b1;
      end
      if (due) begin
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

  // stage 1: input capture, symbol -1 is scaled but not measured
  reg a_valid_reg;
  reg a_ontime_reg;
  reg a_measure_reg;
  reg signed [SMP_W-1:0] a_i_reg;
  reg signed [SMP_W-1:0] a_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
    end
    a_ontime_reg <= s_ontime;
    a_measure_reg <= s_ontime && (ontime_count_reg != {COUNT_W{1'b0}});
    a_i_reg <= s_data[SMP_W-1:0];
    a_q_reg <= s_data[2*SMP_W-1:SMP_W];
  end

  // stage 2: scaling and input power products
  wire signed [SQUARE_W-1:0] input_ii = a_i_reg * a_i_reg;
  wire signed [SQUARE_W-1:0] input_qq = a_q_reg * a_q_reg;
  reg b_valid_reg;
  reg b_ontime_reg;
  reg b_measure_reg;
  reg signed [SCALED_W-1:0] b_i_reg;
  reg signed [SCALED_W-1:0] b_q_reg;
  reg [SQUARE_W-1:0] b_ii_reg;
  reg [SQUARE_W-1:0] b_qq_reg;
  reg [GAIN_W-1:0] b_gain_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
    b_ontime_reg <= a_ontime_reg;
    b_measure_reg <= a_measure_reg;
    b_i_reg <= a_i_reg * $signed({1'b0, gain_reg});
    b_q_reg <= a_q_reg * $signed({1'b0, gain_reg});
    b_ii_reg <= input_ii[SQUARE_W-1:0];
    b_qq_reg <= input_qq[SQUARE_W-1:0];
    b_gain_reg <= gain_reg;
  end

  // stage 3: detector input
  // verilator lint_off UNUSEDSIGNAL
  // the floor compares whole units of its own LSB
  wire [POWER_W-1:0] input_power = b_ii_reg + b_qq_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg c_valid_reg;
  reg c_ontime_reg;
  reg c_measure_reg;
  reg signed [SMP_W-1:0] c_i_reg;
  reg signed [SMP_W-1:0] c_q_reg;
  reg [POWER_W-FLOOR_SHIFT-1:0] c_input_power_reg;
  reg [GAIN_W-1:0] c_gain_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
    c_ontime_reg <= b_ontime_reg;
    c_measure_reg <= b_measure_reg;
    c_i_reg <= sat_scaled(b_i_reg);
    c_q_reg <= sat_scaled(b_q_reg);
    c_input_power_reg <= input_power[POWER_W-1:FLOOR_SHIFT];
    c_gain_reg <= b_gain_reg;
  end

  assign m_valid = c_valid_reg;
  assign m_ontime = c_ontime_reg;
  assign m_data = {c_q_reg, c_i_reg};
  assign scale_busy = a_valid_reg || b_valid_reg || c_valid_reg;

  // stage 4: scaled power products and hold decision
  wire signed [SQUARE_W-1:0] scaled_ii = c_i_reg * c_i_reg;
  wire signed [SQUARE_W-1:0] scaled_qq = c_q_reg * c_q_reg;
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
    d_hold_reg <= c_input_power_reg < {{(POWER_W - FLOOR_SHIFT - 16) {1'b0}}, floor_power};
    d_ii_reg   <= scaled_ii[SQUARE_W-1:0];
    d_qq_reg   <= scaled_qq[SQUARE_W-1:0];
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

  // stage 7: error times loop gain
  reg g_valid_reg;
  reg g_hold_reg;
  reg signed [NORM_PROD_W-1:0] g_norm_prod_reg;
  reg [GAIN_W-1:0] g_gain_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      g_valid_reg <= 1'b0;
    end else begin
      g_valid_reg <= f_valid_reg;
    end
    g_hold_reg <= f_hold_reg;
    g_norm_prod_reg <= f_error_reg * $signed({1'b0, agc_k});
    g_gain_reg <= f_gain_reg;
  end

  // stage 8: normalized error
  reg h_valid_reg;
  reg h_hold_reg;
  reg signed [NORM_W-1:0] h_norm_reg;
  reg [GAIN_W-1:0] h_gain_reg;
  localparam [NORM_PROD_W-1:0] NORM_ROUND = 1 << (NORM_SHIFT - 1);
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  wire signed [NORM_PROD_W-1:0] norm_sum = g_norm_prod_reg + $signed(NORM_ROUND);
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (rst || clear) begin
      h_valid_reg <= 1'b0;
    end else begin
      h_valid_reg <= g_valid_reg;
    end
    h_hold_reg <= g_hold_reg;
    h_norm_reg <= norm_sum[NORM_PROD_W-1:NORM_SHIFT];
    h_gain_reg <= g_gain_reg;
  end

  // stage 9: gain times normalized error
  reg i_valid_reg;
  reg i_hold_reg;
  reg signed [GAIN_PROD_W-1:0] i_prod_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      i_valid_reg <= 1'b0;
    end else begin
      i_valid_reg <= h_valid_reg;
    end
    i_hold_reg <= h_hold_reg;
    i_prod_reg <= h_norm_reg * $signed({1'b0, h_gain_reg});
  end

  // stage 10: gain change
  localparam [GAIN_PROD_W-1:0] CHANGE_ROUND = 1 << (STEP_SHIFT - 1);
  // verilator lint_off UNUSEDSIGNAL
  // the low bits are dropped by the rounding shift
  wire signed [GAIN_PROD_W-1:0] change_sum = i_prod_reg + $signed(CHANGE_ROUND);
  // verilator lint_on UNUSEDSIGNAL

  assign step_push = i_valid_reg;
  assign step_push_data = i_hold_reg ? {STEP_W{1'b0}} :
      {change_sum[GAIN_PROD_W-1], change_sum[GAIN_PROD_W-1:STEP_SHIFT]};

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
