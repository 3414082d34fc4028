module hhb_acq_est (
    input  wire         clk,
    input  wire         rst,
    input  wire         clear,
    input  wire [127:0] uw_bits,
    input  wire [  6:0] uw_last,
    input  wire         in_valid,
    input  wire [ 31:0] in_data,
    input  wire         start,
    output wire         done,
    output wire [ 15:0] freq,
    output wire [ 15:0] phase,
    output wire [ 15:0] amp,
    output wire [ 15:0] inv_amp,
    output wire [ 15:0] snr,
    output wire         busy
);

  `include "hhb_acq_tables.vh"

  localparam integer UW_MAX = 128;
  localparam integer ADDR_W = 7;
  localparam integer LAGS = 8;
  localparam integer SAMPLE_W = 16;
  localparam integer R_W = 18;
  localparam integer B_W = 21;
  localparam integer LR_PROD_W = R_W + B_W;
  localparam integer LR_SUM_W = LR_PROD_W + 1;
  localparam integer LR_TERM_W = LR_SUM_W - 8;
  localparam integer S_W = 40;
  localparam integer TRIG_W = 16;
  localparam integer ROT_PROD_W = R_W + TRIG_W;
  localparam integer ROT_SUM_W = ROT_PROD_W + 1;
  localparam integer V_W = ROT_SUM_W - 15;
  localparam integer Y_W = 26;
  localparam integer POW_PROD_W = 2 * R_W;
  localparam integer POW_W = 41;
  localparam integer ANGLE_W = 24;
  localparam integer MAG_W = S_W + 3;
  localparam integer YM_W = 24;
  localparam integer A8_W = 32;
  localparam integer YSQ_W = 2 * YM_W;
  localparam integer LPR_W = POW_W + 8;
  localparam integer V_DIFF_W = LPR_W + 1;
  localparam integer LPR_SPLIT = 24;
  localparam integer LPR_LOW_W = LPR_SPLIT + 8;
  localparam integer SCALAR_X_W = YM_W + 5;
  localparam integer SCALAR_Y_W = ANGLE_W + 1;
  localparam integer SCALAR_W = SCALAR_X_W + SCALAR_Y_W;
  localparam integer DIV_NUM_W = YSQ_W + 8;
  localparam integer DIV_DEN_W = V_DIFF_W - 1;
  localparam [15:0] GAIN_FIX = 16'd39797;
  localparam signed [2*ANGLE_W:0] FREQ_ROUND = 49'sd1 <<< 30;
  localparam [SCALAR_W-1:0] SCALAR_ROUND = 54'd32768;
  localparam signed [ROT_SUM_W-1:0] ROT_ROUND = 35'sd16384;
  localparam [3:0] LAG_MAX = 4'd8;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_DRAIN = 5'd1;
  localparam [4:0] ST_ANGLE = 5'd2;
  localparam [4:0] ST_ANGLE_WAIT = 5'd3;
  localparam [4:0] ST_FREQ_IN = 5'd4;
  localparam [4:0] ST_FREQ_PROD = 5'd5;
  localparam [4:0] ST_FREQ_OUT = 5'd6;
  localparam [4:0] ST_SWEEP = 5'd7;
  localparam [4:0] ST_SWEEP_DRAIN = 5'd8;
  localparam [4:0] ST_VECTOR = 5'd9;
  localparam [4:0] ST_VECTOR_WAIT = 5'd10;
  localparam [4:0] ST_GAIN_IN = 5'd11;
  localparam [4:0] ST_GAIN_PROD = 5'd12;
  localparam [4:0] ST_GAIN_OUT = 5'd13;
  localparam [4:0] ST_AMP_PROD = 5'd14;
  localparam [4:0] ST_SQUARE_PROD = 5'd15;
  localparam [4:0] ST_POWER_LOW = 5'd16;
  localparam [4:0] ST_POWER_HIGH = 5'd17;
  localparam [4:0] ST_NOISE = 5'd18;
  localparam [4:0] ST_INV_DIVIDE = 5'd19;
  localparam [4:0] ST_INV_WAIT = 5'd20;
  localparam [4:0] ST_SNR_DIVIDE = 5'd21;
  localparam [4:0] ST_SNR_WAIT = 5'd22;
  localparam [4:0] ST_DONE = 5'd23;

  reg  [4:0] state_reg;

  // lag count N = min(8, L-1)
  wire [3:0] lags = (uw_last >= {3'd0, LAG_MAX}) ? LAG_MAX : uw_last[3:0];

  // unique-word intake
  reg  [ADDR_W:0] count_reg;
  reg  [   127:0] sign_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      count_reg <= {(ADDR_W + 1) {1'b0}};
      sign_reg  <= uw_bits;
    end else if (in_valid) begin
      count_reg <= count_reg + 1'b1;
      sign_reg  <= {1'b0, sign_reg[127:1]};
    end
  end

  reg                       valid1_reg;
  reg        [  ADDR_W-1:0] addr1_reg;
  reg                       negate1_reg;
  reg signed [SAMPLE_W-1:0] u_i_reg;
  reg signed [SAMPLE_W-1:0] u_q_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      addr1_reg   <= count_reg[ADDR_W-1:0];
      negate1_reg <= sign_reg[0];
      u_i_reg     <= in_data[15:0];
      u_q_reg     <= in_data[31:16];
    end
  end

  // modulation removal
  wire signed [   R_W-1:0] u_i_wide = {{(R_W - SAMPLE_W) {u_i_reg[SAMPLE_W-1]}}, u_i_reg};
  wire signed [   R_W-1:0] u_q_wide = {{(R_W - SAMPLE_W) {u_q_reg[SAMPLE_W-1]}}, u_q_reg};
  wire signed [   R_W-1:0] plain_re = u_i_wide + u_q_wide;
  wire signed [   R_W-1:0] plain_im = u_q_wide - u_i_wide;

  reg                      valid2_reg;
  reg         [ADDR_W-1:0] addr2_reg;
  reg signed  [   R_W-1:0] r_re_reg;
  reg signed  [   R_W-1:0] r_im_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      addr2_reg <= addr1_reg;
      r_re_reg  <= negate1_reg ? -plain_re : plain_re;
      r_im_reg  <= negate1_reg ? -plain_im : plain_im;
    end
  end

  // last eight symbols
  // not cleared, because the lag sum takes only lags up to the symbol index
  reg signed [R_W-1:0] hist_re_reg[1:LAGS];
  reg signed [R_W-1:0] hist_im_reg[1:LAGS];

  integer lag;
  always @(posedge clk) begin
    if (valid2_reg) begin
      hist_re_reg[1] <= r_re_reg;
      hist_im_reg[1] <= r_im_reg;
      for (lag = 2; lag <= LAGS; lag = lag + 1) begin
        hist_re_reg[lag] <= hist_re_reg[lag-1];
        hist_im_reg[lag] <= hist_im_reg[lag-1];
      end
    end
  end

  // lag sum B(k) over lags max(1, N+1-k) .. min(N, k)
  // Lags m and N+1-m then pair with the same number of symbols, which keeps the
  // angle of the sum linear in the frequency near the start of a short word.
  wire [ADDR_W:0] addr2_wide = {1'b0, addr2_reg};
  wire [ADDR_W:0] lags_wide = {{(ADDR_W - 3) {1'b0}}, lags};
  reg [ADDR_W:0] lag_wide;
  reg signed [B_W-1:0] lag_re;
  reg signed [B_W-1:0] lag_im;

  integer tap;
  always @(*) begin
    lag_re = {B_W{1'b0}};
    lag_im = {B_W{1'b0}};
    for (tap = 1; tap <= LAGS; tap = tap + 1) begin
      lag_wide = tap[ADDR_W:0];
      if ((lag_wide <= lags_wide) && (lag_wide <= addr2_wide) &&
          (lag_wide + addr2_wide > lags_wide)) begin
        lag_re = lag_re + {{(B_W - R_W) {hist_re_reg[tap][R_W-1]}}, hist_re_reg[tap]};
        lag_im = lag_im + {{(B_W - R_W) {hist_im_reg[tap][R_W-1]}}, hist_im_reg[tap]};
      end
    end
  end

  // shared multipliers
  // The intake holds each symbol for two clocks (real, then imaginary products),
  // so in_valid must never be high in two clocks in a row.
  reg                  hold_use_reg;
  reg signed [R_W-1:0] hold_r_re_reg;
  reg signed [R_W-1:0] hold_r_im_reg;
  reg signed [B_W-1:0] hold_b_re_reg;
  reg signed [B_W-1:0] hold_b_im_reg;
  reg                  valid3_reg;
  reg                  valid4_reg;
  reg                  valid5_reg;
  reg                  valid6_reg;
  reg                  use4_reg;
  reg                  use5_reg;
  reg                  use6_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid3_reg <= 1'b0;
      valid4_reg <= 1'b0;
      valid5_reg <= 1'b0;
      valid6_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
      valid4_reg <= valid3_reg;
      valid5_reg <= valid4_reg;
      valid6_reg <= valid5_reg;
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      hold_use_reg  <= ({addr2_reg, 1'b0} > lags_wide);
      hold_r_re_reg <= r_re_reg;
      hold_r_im_reg <= r_im_reg;
      hold_b_re_reg <= lag_re;
      hold_b_im_reg <= lag_im;
    end
    use4_reg <= hold_use_reg;
    use5_reg <= use4_reg;
    use6_reg <= use5_reg;
  end

  reg valid_s2_reg;
  reg signed [R_W-1:0] rot_re_reg;
  reg signed [R_W-1:0] rot_im_reg;
  reg signed [R_W:0] rot_sum_reg;
  reg signed [TRIG_W-1:0] cos_s2_reg;
  reg signed [TRIG_W:0] sin_minus_cos_reg;
  reg signed [TRIG_W:0] cos_plus_sin_reg;

  wire signed [R_W-1:0] first_r = valid4_reg ? hold_r_im_reg : hold_r_re_reg;
  wire signed [R_W-1:0] second_r = valid4_reg ? hold_r_re_reg : hold_r_im_reg;
  wire signed [      R_W-1:0] mul_a_x = valid_s2_reg ?
      {{(R_W - TRIG_W) {cos_s2_reg[TRIG_W-1]}}, cos_s2_reg} : first_r;
  wire signed [      B_W-1:0] mul_a_y = valid_s2_reg ?
      {{(B_W - R_W - 1) {rot_sum_reg[R_W]}}, rot_sum_reg} : hold_b_re_reg;
  wire signed [R_W-1:0] mul_b_x = valid_s2_reg ? rot_im_reg : second_r;
  wire signed [      B_W-1:0] mul_b_y = valid_s2_reg ?
      {{(B_W - TRIG_W - 1) {sin_minus_cos_reg[TRIG_W]}}, sin_minus_cos_reg} : hold_b_im_reg;
  wire signed [R_W-1:0] mul_c_x = valid_s2_reg ? rot_re_reg : first_r;
  wire signed [      R_W-1:0] mul_c_y = valid_s2_reg ?
      {{(R_W - TRIG_W - 1) {cos_plus_sin_reg[TRIG_W]}}, cos_plus_sin_reg} : first_r;

  reg signed [LR_PROD_W-1:0] prod_a_reg;
  reg signed [LR_PROD_W-1:0] prod_b_reg;
  reg signed [POW_PROD_W-1:0] prod_c_reg;

  always @(posedge clk) begin
    prod_a_reg <= mul_a_x * mul_a_y;
    prod_b_reg <= mul_b_x * mul_b_y;
    prod_c_reg <= mul_c_x * mul_c_y;
  end

  // r(k) conj(B(k)), summed from 2k > N, and the symbol power
  // rounding shifts drop the low bits, and the range keeps the top bits at the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LR_SUM_W-1:0] lr_re = {prod_a_reg[LR_PROD_W-1], prod_a_reg} +
      {prod_b_reg[LR_PROD_W-1], prod_b_reg} + 40'sd128;
  wire signed [LR_SUM_W-1:0] lr_im = {prod_a_reg[LR_PROD_W-1], prod_a_reg} -
      {prod_b_reg[LR_PROD_W-1], prod_b_reg} + 40'sd128;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [LR_TERM_W-1:0] term_re_reg;
  reg signed [LR_TERM_W-1:0] term_im_reg;
  reg signed [S_W-1:0] sum_re_reg;
  reg signed [S_W-1:0] sum_im_reg;
  reg [POW_W-1:0] power_sum_reg;

  always @(posedge clk) begin
    if (valid4_reg) begin
      term_re_reg <= lr_re[LR_SUM_W-1:8];
    end
    if (valid5_reg) begin
      term_im_reg <= lr_im[LR_SUM_W-1:8];
    end
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      sum_re_reg    <= {S_W{1'b0}};
      sum_im_reg    <= {S_W{1'b0}};
      power_sum_reg <= {POW_W{1'b0}};
    end else begin
      if (valid6_reg && use6_reg) begin
        sum_re_reg <= sum_re_reg + {{(S_W - LR_TERM_W) {term_re_reg[LR_TERM_W-1]}}, term_re_reg};
        sum_im_reg <= sum_im_reg + {{(S_W - LR_TERM_W) {term_im_reg[LR_TERM_W-1]}}, term_im_reg};
      end
      if (valid4_reg || valid5_reg) begin
        power_sum_reg <= power_sum_reg + {{(POW_W - POW_PROD_W) {1'b0}}, prod_c_reg};
      end
    end
  end

  // unique-word buffer
  reg  [     15:0] sweep_phase_reg;
  reg  [ ADDR_W:0] sweep_count_reg;
  wire             sweep_active = (state_reg == ST_SWEEP);
  wire [2*R_W-1:0] buffer_word;

  hhb_ram_2p #(
      .DEPTH (UW_MAX),
      .WIDTH (2 * R_W),
      .ADDR_W(ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (valid2_reg),
      .wr_addr(addr2_reg),
      .wr_data({r_im_reg, r_re_reg}),
      .wr_mask({(2 * R_W) {1'b1}}),
      .rd_en  (sweep_active),
      .rd_addr(sweep_count_reg[ADDR_W-1:0]),
      .rd_data(buffer_word)
  );

  // shared vectoring CORDIC
  reg signed [Y_W-1:0] y_re_reg;
  reg signed [Y_W-1:0] y_im_reg;
  wire cordic_start = (state_reg == ST_ANGLE) || (state_reg == ST_VECTOR);
  wire signed [S_W-1:0] cordic_x = (state_reg == ST_ANGLE) ? sum_re_reg :
      {{(S_W - Y_W) {y_re_reg[Y_W-1]}}, y_re_reg};
  wire signed [S_W-1:0] cordic_y = (state_reg == ST_ANGLE) ? sum_im_reg :
      {{(S_W - Y_W) {y_im_reg[Y_W-1]}}, y_im_reg};
  wire cordic_done;
  // the unique-word correlation never needs more than 28 magnitude bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAG_W-1:0] cordic_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ANGLE_W-1:0] cordic_angle;

  hhb_acq_cordic #(
      .IN_W(S_W)
  ) u_cordic (
      .clk      (clk),
      .rst      (rst || clear),
      .start    (cordic_start),
      .x        (cordic_x),
      .y        (cordic_y),
      .done     (cordic_done),
      .magnitude(cordic_magnitude),
      .angle    (cordic_angle)
  );

  // scalar multiplier for the frequency, gain, amplitude and noise steps
  reg signed [SCALAR_X_W-1:0] scalar_x_reg;
  reg signed [SCALAR_Y_W-1:0] scalar_y_reg;
  reg signed [SCALAR_W-1:0] scalar_prod_reg;
  reg [15:0] freq_reg;

  always @(posedge clk) begin
    scalar_prod_reg <= scalar_x_reg * scalar_y_reg;
  end

  // rounding shifts drop the low bits, and the range keeps the top bits at the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*ANGLE_W:0] freq_round = scalar_prod_reg[2*ANGLE_W:0] + FREQ_ROUND;
  wire signed [2*ANGLE_W-31:0] freq_wide = freq_round[2*ANGLE_W:31];
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [15:0] freq_next = (lags == 4'd0) ? 16'sd0 :
      (freq_wide > 18'sd32767) ? 16'sh7fff :
      (freq_wide < -18'sd32768) ? 16'sh8000 : freq_wide[15:0];

  // derotation sweep, the table index keeps the top ten phase bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] phase_round = sweep_phase_reg + 16'd32;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] sine_index = phase_round[15:6];

  reg valid_s1_reg;
  reg keep_s1_reg;
  reg [9:0] index_s1_reg;
  reg signed [R_W-1:0] word_re_reg;
  reg signed [R_W-1:0] word_im_reg;
  reg signed [TRIG_W-1:0] cos_s1_reg;
  reg signed [TRIG_W-1:0] sin_s1_reg;
  reg valid_s1b_reg;
  reg valid_s3_reg;
  reg valid_s4_reg;
  reg signed [V_W-1:0] v_re_reg;
  reg signed [V_W-1:0] v_im_reg;

  function signed [TRIG_W-1:0] sine;
    input [9:0] index;
    reg [ 8:0] entry;
    reg [14:0] value;
    begin
      entry = index[8] ? 9'd256 - {1'b0, index[7:0]} : {1'b0, index[7:0]};
      value = acq_sine_quarter(entry);
      sine  = index[9] ? -$signed({1'b0, value}) : $signed({1'b0, value});
    end
  endfunction

  wire sweep_last = (sweep_count_reg == {1'b0, uw_last});

  always @(posedge clk) begin
    if (rst || clear) begin
      valid_s1_reg  <= 1'b0;
      valid_s1b_reg <= 1'b0;
      valid_s2_reg  <= 1'b0;
      valid_s3_reg  <= 1'b0;
      valid_s4_reg  <= 1'b0;
    end else begin
      valid_s1_reg  <= sweep_active;
      valid_s1b_reg <= valid_s1_reg;
      valid_s2_reg  <= valid_s1b_reg;
      valid_s3_reg  <= valid_s2_reg;
      valid_s4_reg  <= valid_s3_reg;
    end
  end

  // three products per symbol: c (re + im), im (s - c) and re (c + s)
  always @(posedge clk) begin
    if (sweep_active) begin
      keep_s1_reg  <= (sweep_count_reg < count_reg);
      index_s1_reg <= sine_index;
    end
    if (valid_s1_reg) begin
      word_re_reg <= keep_s1_reg ? buffer_word[R_W-1:0] : {R_W{1'b0}};
      word_im_reg <= keep_s1_reg ? buffer_word[2*R_W-1:R_W] : {R_W{1'b0}};
      cos_s1_reg  <= sine(index_s1_reg + 10'd256);
      sin_s1_reg  <= sine(index_s1_reg);
    end
    if (valid_s1b_reg) begin
      rot_re_reg        <= word_re_reg;
      rot_im_reg        <= word_im_reg;
      rot_sum_reg       <= {word_re_reg[R_W-1], word_re_reg} + {word_im_reg[R_W-1], word_im_reg};
      cos_s2_reg        <= cos_s1_reg;
      sin_minus_cos_reg <= {sin_s1_reg[TRIG_W-1], sin_s1_reg} - {cos_s1_reg[TRIG_W-1], cos_s1_reg};
      cos_plus_sin_reg  <= {cos_s1_reg[TRIG_W-1], cos_s1_reg} + {sin_s1_reg[TRIG_W-1], sin_s1_reg};
    end
  end

  // rounding shifts drop the low bits, and the range keeps the top bits at the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ROT_SUM_W-1:0] v_re_sum = prod_a_reg[ROT_SUM_W-1:0] + prod_b_reg[ROT_SUM_W-1:0] +
      ROT_ROUND;
  wire signed [ROT_SUM_W-1:0] v_im_sum = prod_a_reg[ROT_SUM_W-1:0] - prod_c_reg[ROT_SUM_W-1:0] +
      ROT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (valid_s3_reg) begin
      v_re_reg <= v_re_sum[ROT_SUM_W-1:15];
      v_im_reg <= v_im_sum[ROT_SUM_W-1:15];
    end
  end

  always @(posedge clk) begin
    if (rst || clear || state_reg == ST_FREQ_OUT) begin
      y_re_reg <= {Y_W{1'b0}};
      y_im_reg <= {Y_W{1'b0}};
    end else if (valid_s4_reg) begin
      y_re_reg <= y_re_reg + {{(Y_W - V_W) {v_re_reg[V_W-1]}}, v_re_reg};
      y_im_reg <= y_im_reg + {{(Y_W - V_W) {v_im_reg[V_W-1]}}, v_im_reg};
    end
  end

  // amplitude, phase and noise
  reg [ANGLE_W-1:0] theta_reg;
  reg [YM_W-1:0] ym_reg;
  reg [YSQ_W-1:0] ysq_reg;
  reg [LPR_LOW_W-1:0] lpr_low_reg;
  reg [A8_W-1:0] a8_reg;
  reg signed [V_DIFF_W-1:0] noise_reg;
  reg [15:0] amp_reg;
  reg [15:0] phase_reg;
  reg [15:0] inv_amp_reg;
  reg [15:0] snr_reg;

  // rounding shifts drop the low bits, and the range keeps the top bits at the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALAR_W-1:0] scalar_round = scalar_prod_reg + SCALAR_ROUND;
  wire [A8_W:0] amp_round = {1'b0, a8_reg} + 33'd128;
  wire [23:0] phase_sum = theta_reg + {sweep_phase_reg, 8'd0} + 24'd128;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [A8_W-1:0] a8_next = scalar_round[A8_W+15:16];
  wire [LPR_W-1:0] lpr = {scalar_prod_reg[LPR_W-LPR_SPLIT-1:0], {LPR_SPLIT{1'b0}}} +
      {{(LPR_W - LPR_LOW_W) {1'b0}}, lpr_low_reg};
  wire signed [V_DIFF_W-1:0] noise_next = $signed(
      {1'b0, lpr}
  ) - $signed(
      {{(V_DIFF_W - YSQ_W) {1'b0}}, ysq_reg}
  );

  // one divider, for INV_AMP first and SNR second
  wire snr_step = (state_reg == ST_SNR_DIVIDE) || (state_reg == ST_SNR_WAIT);
  wire divide_start = (state_reg == ST_INV_DIVIDE) || (state_reg == ST_SNR_DIVIDE);
  wire [DIV_NUM_W-1:0] divide_num = snr_step ? {ysq_reg, 8'd0} :
      {{(DIV_NUM_W - A8_W - 2) {1'b0}}, 2'b10, a8_reg};
  wire [DIV_DEN_W-1:0] divide_den = snr_step ? noise_reg[V_DIFF_W-2:0] :
      {{(DIV_DEN_W - A8_W - 1) {1'b0}}, a8_reg, 1'b0};
  wire divide_done;
  wire [15:0] quotient;

  hhb_acq_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div (
      .clk     (clk),
      .rst     (rst || clear),
      .start   (divide_start),
      .num     (divide_num),
      .den     (divide_den),
      .done    (divide_done),
      .quotient(quotient)
  );

  // sequencer
  wire intake_busy = valid1_reg || valid2_reg || valid3_reg || valid4_reg || valid5_reg ||
      valid6_reg;
  wire sweep_busy = valid_s1_reg || valid_s1b_reg || valid_s2_reg || valid_s3_reg || valid_s4_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (!intake_busy) begin
            state_reg <= ST_ANGLE;
          end
        end
        ST_ANGLE: state_reg <= ST_ANGLE_WAIT;
        ST_ANGLE_WAIT: begin
          if (cordic_done) begin
            state_reg <= ST_FREQ_IN;
          end
        end
        ST_FREQ_IN: state_reg <= ST_FREQ_PROD;
        ST_FREQ_PROD: state_reg <= ST_FREQ_OUT;
        ST_FREQ_OUT: state_reg <= ST_SWEEP;
        ST_SWEEP: begin
          if (sweep_last) begin
            state_reg <= ST_SWEEP_DRAIN;
          end
        end
        ST_SWEEP_DRAIN: begin
          if (!sweep_busy) begin
            state_reg <= ST_VECTOR;
          end
        end
        ST_VECTOR: state_reg <= ST_VECTOR_WAIT;
        ST_VECTOR_WAIT: begin
          if (cordic_done) begin
            state_reg <= ST_GAIN_IN;
          end
        end
        ST_GAIN_IN: state_reg <= ST_GAIN_PROD;
        ST_GAIN_PROD: state_reg <= ST_GAIN_OUT;
        ST_GAIN_OUT: state_reg <= ST_AMP_PROD;
        ST_AMP_PROD: state_reg <= ST_SQUARE_PROD;
        ST_SQUARE_PROD: state_reg <= ST_POWER_LOW;
        ST_POWER_LOW: state_reg <= ST_POWER_HIGH;
        ST_POWER_HIGH: state_reg <= ST_NOISE;
        ST_NOISE: state_reg <= ST_INV_DIVIDE;
        ST_INV_DIVIDE: state_reg <= ST_INV_WAIT;
        ST_INV_WAIT: begin
          if (divide_done) begin
            state_reg <= ST_SNR_DIVIDE;
          end
        end
        ST_SNR_DIVIDE: state_reg <= ST_SNR_WAIT;
        ST_SNR_WAIT: begin
          if (divide_done) begin
            state_reg <= ST_DONE;
          end
        end
        default: state_reg <= ST_DONE;
      endcase
    end
  end

  // the scalar multiplier takes its operands one state ahead of each product
  always @(posedge clk) begin
    if (state_reg == ST_ANGLE_WAIT && cordic_done) begin
      scalar_x_reg <= {{(SCALAR_X_W - ANGLE_W) {cordic_angle[ANGLE_W-1]}}, cordic_angle};
      scalar_y_reg <= $signed({1'b0, acq_freq_scale(lags[2:0] - 3'd1)});
    end
    if (state_reg == ST_FREQ_PROD) begin
      freq_reg <= freq_next;
    end
    if (state_reg == ST_FREQ_OUT) begin
      sweep_phase_reg <= 16'd0;
      sweep_count_reg <= {(ADDR_W + 1) {1'b0}};
    end
    if (sweep_active) begin
      sweep_phase_reg <= sweep_phase_reg + freq_reg;
      sweep_count_reg <= sweep_count_reg + 1'b1;
    end
    if (state_reg == ST_VECTOR_WAIT && cordic_done) begin
      theta_reg    <= cordic_angle;
      scalar_x_reg <= $signed({1'b0, cordic_magnitude[YM_W+3:0]});
      scalar_y_reg <= $signed({{(SCALAR_Y_W - 16) {1'b0}}, GAIN_FIX});
    end
    if (state_reg == ST_GAIN_PROD) begin
      ym_reg <= scalar_round[YM_W+15:16];
    end
    if (state_reg == ST_GAIN_OUT) begin
      scalar_x_reg <= $signed({{(SCALAR_X_W - YM_W) {1'b0}}, ym_reg});
      scalar_y_reg <= $signed({1'b0, acq_amp_scale(uw_last)});
    end
    if (state_reg == ST_AMP_PROD) begin
      scalar_y_reg <= $signed({{(SCALAR_Y_W - YM_W) {1'b0}}, ym_reg});
    end
    if (state_reg == ST_SQUARE_PROD) begin
      a8_reg       <= a8_next;
      scalar_x_reg <= $signed({{(SCALAR_X_W - 8) {1'b0}}, {1'b0, uw_last} + 8'd1});
      scalar_y_reg <= $signed({1'b0, power_sum_reg[LPR_SPLIT-1:0]});
    end
    if (state_reg == ST_POWER_LOW) begin
      ysq_reg <= scalar_prod_reg[YSQ_W-1:0];
      scalar_y_reg <= $signed(
          {{(SCALAR_Y_W - POW_W + LPR_SPLIT) {1'b0}}, power_sum_reg[POW_W-1:LPR_SPLIT]}
      );
    end
    if (state_reg == ST_POWER_HIGH) begin
      lpr_low_reg <= scalar_prod_reg[LPR_LOW_W-1:0];
    end
    if (state_reg == ST_NOISE) begin
      noise_reg <= noise_next;
      phase_reg <= phase_sum[23:8];
      amp_reg   <= (amp_round[A8_W:8] > 25'd65535) ? 16'hffff : amp_round[23:8];
    end
    if (state_reg == ST_INV_WAIT && divide_done) begin
      inv_amp_reg <= quotient;
    end
    if (state_reg == ST_SNR_WAIT && divide_done) begin
      snr_reg <= (noise_reg <= 0) ? 16'hffff : quotient;
    end
  end


  assign done = (state_reg == ST_DONE);
  assign freq = freq_reg;
  assign phase = phase_reg;
  assign amp = amp_reg;
  assign inv_amp = inv_amp_reg;
  assign snr = snr_reg;
  assign busy = (state_reg != ST_IDLE && state_reg != ST_DONE) || intake_busy;

endmodule
