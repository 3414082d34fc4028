`include "hhb_defs.vh"

module hhb_trk_pll #(
    parameter integer INFO_W  = 5,
    parameter integer INTEG_W = 56
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              burst_start,
    input  wire [       1:0] mod,
    input  wire [      15:0] phase,
    input  wire [      15:0] freq_coarse,
    input  wire              s_valid,
    input  wire [INFO_W-1:0] s_info,
    input  wire              s_loop,
    input  wire              s_pilot,
    input  wire [      15:0] s_yn_i,
    input  wire [      15:0] s_yn_q,
    input  wire [      15:0] s_angle,
    input  wire              s_outer,
    input  wire [      16:0] s_gain_prop,
    input  wire [      16:0] s_gain_integ,
    output wire              m_valid,
    output wire [INFO_W-1:0] m_info,
    output wire [      15:0] m_w_i,
    output wire [      15:0] m_w_q,
    output wire [      15:0] freq_track
);

  `include "gen/hhb_trk_tables.vh"

  localparam integer PHASE_W = 16;
  localparam integer NCO_W = 38;
  localparam integer NCO_TOP = NCO_W - PHASE_W;
  localparam integer GAIN_PRODUCT_W = 34;
  localparam integer GAIN_W = 17;
  localparam integer PROP_SHIFT = 6;
  localparam integer SAMPLE_W = 16;
  localparam integer SINE_W = 16;
  localparam integer ROT_PRODUCT_W = 32;
  localparam integer ROT_SHIFT = 14;
  localparam integer QUARTER = 256;
  localparam integer OUTER_SECTORS = 12;
  localparam integer FREQ_SHIFT = 22;
  localparam integer OFFSET_W = INTEG_W - FREQ_SHIFT + 1;
  localparam integer INTEG_HIGH_W = INTEG_W - NCO_W;
  localparam [PHASE_W-1:0] PILOT_ANGLE = 16'd8192;
  localparam [PHASE_W-1:0] INDEX_HALF = 16'd32;
  localparam signed [ROT_PRODUCT_W:0] ROT_HALF = 33'sd8192;
  localparam signed [ROT_PRODUCT_W:0] SAMPLE_MAX = 33'sd32767;
  localparam signed [ROT_PRODUCT_W:0] SAMPLE_MIN = -33'sd32768;
  localparam signed [OFFSET_W-1:0] FREQ_MAX = 32767;
  localparam signed [OFFSET_W-1:0] FREQ_MIN = -32768;

  // loop state
  reg  [     PHASE_W-1:0] base_reg;
  reg  [       NCO_W-1:0] phi_acc_reg;
  reg  [       NCO_W-1:0] phi_prev_reg;
  reg                     ahead_reg;
  reg  [       NCO_W-1:0] integ_low_reg;
  reg  [INTEG_HIGH_W-1:0] integ_high_reg;
  reg  [INTEG_HIGH_W-1:0] integ_high_step_reg;
  reg                     integ_carry_reg;

  // stage a: residual angle and total phase
  reg                     a_valid_reg;
  reg  [      INFO_W-1:0] a_info_reg;
  reg                     a_loop_reg;
  reg                     a_pilot_reg;
  reg                     a_outer_reg;
  reg  [      GAIN_W-1:0] a_gain_prop_reg;
  reg  [      GAIN_W-1:0] a_gain_integ_reg;
  reg  [     PHASE_W-1:0] a_residual_reg;
  reg  [     PHASE_W-1:0] a_theta_reg;
  reg  [    SAMPLE_W-1:0] a_yn_i_reg;
  reg  [    SAMPLE_W-1:0] a_yn_q_reg;

  wire                    enter = s_valid && s_loop;
  // only the top 16 bits of the nco phase reach the derotation
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NCO_W-1:0] phi_now = ahead_reg ? phi_prev_reg : phi_acc_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     PHASE_W-1:0] theta = base_reg + phi_now[NCO_W-1:NCO_TOP];

  always @(posedge clk) begin
    a_info_reg       <= s_info;
    a_pilot_reg      <= s_pilot;
    a_outer_reg      <= s_outer;
    a_gain_prop_reg  <= s_gain_prop;
    a_gain_integ_reg <= s_gain_integ;
    a_residual_reg   <= s_angle - theta;
    a_theta_reg      <= theta;
    a_yn_i_reg       <= s_yn_i;
    a_yn_q_reg       <= s_yn_q;
    if (rst) begin
      a_valid_reg <= 1'b0;
      a_loop_reg  <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
      a_loop_reg  <= enter;
    end
  end

  // stage b: decision and phase error
  reg                          b_loop_reg;
  reg signed [    PHASE_W-1:0] b_error_reg;
  reg        [     GAIN_W-1:0] b_gain_prop_reg;
  reg        [     GAIN_W-1:0] b_gain_integ_reg;

  // the 12 outer-ring errors are formed in parallel and one is picked by sector
  wire       [OUTER_SECTORS:0] at_or_above;
  wire       [    PHASE_W-1:0] outer_error      [0:OUTER_SECTORS-1];

  assign at_or_above[0] = 1'b1;
  assign at_or_above[OUTER_SECTORS] = 1'b0;

  genvar sector;
  generate
    for (sector = 1; sector < OUTER_SECTORS; sector = sector + 1) begin : g_bound
      assign at_or_above[sector] = (a_residual_reg >= trk_outer_bound(sector));
    end
    for (sector = 0; sector < OUTER_SECTORS; sector = sector + 1) begin : g_outer
      assign outer_error[sector] = a_residual_reg - trk_outer_center(sector);
    end
  endgenerate

  reg     [PHASE_W-1:0] outer_pick;
  reg     [PHASE_W-1:0] data_error;
  integer               candidate;

  // qpsk and the inner ring take r mod 2^14 - 2^13, 8psk takes r mod 2^13 as signed
  wire    [PHASE_W-1:0] quarter_error = {{3{~a_residual_reg[13]}}, a_residual_reg[12:0]};
  wire    [PHASE_W-1:0] eighth_error = {{3{a_residual_reg[12]}}, a_residual_reg[12:0]};

  always @(*) begin
    outer_pick = {PHASE_W{1'b0}};
    for (candidate = 0; candidate < OUTER_SECTORS; candidate = candidate + 1) begin
      if (at_or_above[candidate] && !at_or_above[candidate+1]) begin
        outer_pick = outer_pick | outer_error[candidate];
      end
    end
    case (mod)
      `HHB_MOD_8PSK: data_error = eighth_error;
      `HHB_MOD_16APSK: data_error = a_outer_reg ? outer_pick : quarter_error;
      default: data_error = quarter_error;
    endcase
  end

  always @(posedge clk) begin
    b_error_reg <= a_pilot_reg ? (a_residual_reg - PILOT_ANGLE) : data_error;
    b_gain_prop_reg <= a_gain_prop_reg;
    b_gain_integ_reg <= a_gain_integ_reg;
    if (rst) begin
      b_loop_reg <= 1'b0;
    end else begin
      b_loop_reg <= a_loop_reg;
    end
  end

  // stage c: loop gains
  reg                              c_loop_reg;
  // the nco wraps at 2^38, so the top product bit drops out
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed  [GAIN_PRODUCT_W-1:0] c_prop_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [GAIN_PRODUCT_W-1:0] c_integ_reg;

  wire signed [          GAIN_W:0] prop_signed = {1'b0, b_gain_prop_reg};
  wire signed [          GAIN_W:0] integ_signed = {1'b0, b_gain_integ_reg};

  always @(posedge clk) begin
    c_prop_reg  <= b_error_reg * prop_signed;
    c_integ_reg <= b_error_reg * integ_signed;
    if (rst) begin
      c_loop_reg <= 1'b0;
    end else begin
      c_loop_reg <= b_loop_reg;
    end
  end

  // stage d: integrator and nco
  wire signed [INTEG_W-1:0] integ_step = {
    {(INTEG_W - GAIN_PRODUCT_W) {c_integ_reg[GAIN_PRODUCT_W-1]}}, c_integ_reg
  };
  wire [NCO_W-1:0] prop_step = {c_prop_reg[NCO_W-PROP_SHIFT-1:0], {PROP_SHIFT{1'b0}}};
  wire [NCO_W-1:0] phi_step = prop_step + integ_low_reg + integ_step[NCO_W-1:0];
  wire [NCO_W:0] integ_low_sum = {1'b0, integ_low_reg} + {1'b0, integ_step[NCO_W-1:0]};
  wire younger = a_loop_reg || b_loop_reg;

  always @(posedge clk) begin
    if (rst || burst_start) begin
      base_reg            <= phase;
      phi_acc_reg         <= {NCO_W{1'b0}};
      phi_prev_reg        <= {NCO_W{1'b0}};
      ahead_reg           <= 1'b0;
      integ_low_reg       <= {NCO_W{1'b0}};
      integ_high_reg      <= {INTEG_HIGH_W{1'b0}};
      integ_high_step_reg <= {INTEG_HIGH_W{1'b0}};
      integ_carry_reg     <= 1'b0;
    end else begin
      if (enter) begin
        base_reg <= base_reg + freq_coarse;
      end
      if (c_loop_reg) begin
        phi_acc_reg   <= phi_acc_reg + phi_step;
        phi_prev_reg  <= phi_acc_reg;
        integ_low_reg <= integ_low_sum[NCO_W-1:0];
      end

      // The integrator bits above the nco width feed only the frequency
      // readout, so they are added one clock later from a registered carry.
      // This keeps the loop adders at the nco width.
      integ_carry_reg <= c_loop_reg && integ_low_sum[NCO_W];
      integ_high_step_reg <= c_loop_reg ? integ_step[INTEG_W-1:NCO_W] : {INTEG_HIGH_W{1'b0}};
      integ_high_reg <= integ_high_reg + integ_high_step_reg +
          {{(INTEG_HIGH_W - 1) {1'b0}}, integ_carry_reg};

      // A symbol that enters after the update of its predecessor must still
      // see the phase without that update, so the old value is kept.
      if (enter) begin
        ahead_reg <= 1'b0;
      end else if (c_loop_reg && !younger) begin
        ahead_reg <= 1'b1;
      end
    end
  end

  // tracked frequency
  reg signed [OFFSET_W-1:0] freq_offset_reg;
  reg [PHASE_W-1:0] freq_track_reg;

  wire [INTEG_W-1:0] integ = {integ_high_reg, integ_low_reg};
  wire signed [OFFSET_W-1:0] integ_top = {integ[INTEG_W-1], integ[INTEG_W-1:FREQ_SHIFT]};
  wire signed [OFFSET_W-1:0] integ_round = {{(OFFSET_W - 1) {1'b0}}, integ[FREQ_SHIFT-1]};
  wire signed [OFFSET_W-1:0] coarse_wide = {
    {(OFFSET_W - PHASE_W) {freq_coarse[PHASE_W-1]}}, freq_coarse
  };
  wire signed [OFFSET_W-1:0] freq_sum = freq_offset_reg + coarse_wide;

  always @(posedge clk) begin
    freq_offset_reg <= integ_top + integ_round;
    if (freq_sum > FREQ_MAX) begin
      freq_track_reg <= 16'h7fff;
    end else if (freq_sum < FREQ_MIN) begin
      freq_track_reg <= 16'h8000;
    end else begin
      freq_track_reg <= freq_sum[PHASE_W-1:0];
    end
  end

  assign freq_track = freq_track_reg;

  // derotation: sine lookup, held for the two product clocks
  reg                        r1_valid_reg;
  reg                        r1_loop_reg;
  reg         [  INFO_W-1:0] r1_info_reg;
  reg signed  [  SINE_W-1:0] r1_cos_reg;
  reg signed  [  SINE_W-1:0] r1_sin_reg;
  reg signed  [SAMPLE_W-1:0] r1_yn_i_reg;
  reg signed  [SAMPLE_W-1:0] r1_yn_q_reg;

  // the table index keeps bits 15:6 of the rounded phase
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ PHASE_W-1:0] index_sum = a_theta_reg + INDEX_HALF;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [         9:0] index = index_sum[PHASE_W-1:6];
  wire        [         8:0] offset = {1'b0, index[7:0]};
  wire        [         8:0] offset_back = QUARTER[8:0] - offset;
  wire        [        14:0] sine_fwd = trk_quarter_sine(offset);
  wire        [        14:0] sine_back = trk_quarter_sine(offset_back);
  wire signed [  SINE_W-1:0] pos_fwd = {1'b0, sine_fwd};
  wire signed [  SINE_W-1:0] pos_back = {1'b0, sine_back};

  always @(posedge clk) begin
    r1_info_reg <= a_info_reg;
    if (a_loop_reg) begin
      r1_yn_i_reg <= a_yn_i_reg;
      r1_yn_q_reg <= a_yn_q_reg;
      case (index[9:8])
        2'd0: begin
          r1_sin_reg <= pos_fwd;
          r1_cos_reg <= pos_back;
        end
        2'd1: begin
          r1_sin_reg <= pos_back;
          r1_cos_reg <= -pos_fwd;
        end
        2'd2: begin
          r1_sin_reg <= -pos_fwd;
          r1_cos_reg <= -pos_back;
        end
        default: begin
          r1_sin_reg <= -pos_back;
          r1_cos_reg <= pos_fwd;
        end
      endcase
    end
    if (rst) begin
      r1_valid_reg <= 1'b0;
      r1_loop_reg  <= 1'b0;
    end else begin
      r1_valid_reg <= a_valid_reg;
      r1_loop_reg  <= a_loop_reg;
    end
  end

  // Derotation products, two multipliers over two clocks. Only symbols of
  // the loop are derotated, and they arrive at least two clocks apart.
  reg                             r2_valid_reg;
  reg                             r2_loop_reg;
  reg         [       INFO_W-1:0] r2_info_reg;
  reg signed  [ROT_PRODUCT_W-1:0] r2_cos_prod_reg;
  reg signed  [ROT_PRODUCT_W-1:0] r2_sin_prod_reg;

  wire signed [     SAMPLE_W-1:0] cos_operand = r2_loop_reg ? r1_yn_q_reg : r1_yn_i_reg;
  wire signed [     SAMPLE_W-1:0] sin_operand = r2_loop_reg ? r1_yn_i_reg : r1_yn_q_reg;

  always @(posedge clk) begin
    r2_info_reg     <= r1_info_reg;
    r2_cos_prod_reg <= cos_operand * r1_cos_reg;
    r2_sin_prod_reg <= sin_operand * r1_sin_reg;
    if (rst) begin
      r2_valid_reg <= 1'b0;
      r2_loop_reg  <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
      r2_loop_reg  <= r1_loop_reg;
    end
  end

  // derotation: rounding, i from the first products and q from the second
  function [SAMPLE_W-1:0] round_sat;
    input signed [ROT_PRODUCT_W:0] sum;
    reg signed [ROT_PRODUCT_W:0] shifted;
    begin
      shifted = (sum + ROT_HALF) >>> ROT_SHIFT;
      if (shifted > SAMPLE_MAX) begin
        round_sat = 16'h7fff;
      end else if (shifted < SAMPLE_MIN) begin
        round_sat = 16'h8000;
      end else begin
        round_sat = shifted[SAMPLE_W-1:0];
      end
    end
  endfunction

  reg r3_valid_reg;
  reg r3_loop_reg;
  reg [INFO_W-1:0] r3_info_reg;
  reg [SAMPLE_W-1:0] r3_w_i_reg;

  wire signed [ROT_PRODUCT_W:0] cos_wide = {r2_cos_prod_reg[ROT_PRODUCT_W-1], r2_cos_prod_reg};
  wire signed [ROT_PRODUCT_W:0] sin_wide = {r2_sin_prod_reg[ROT_PRODUCT_W-1], r2_sin_prod_reg};
  wire signed [ROT_PRODUCT_W:0] rot_sum = r3_loop_reg ? (cos_wide - sin_wide) : (cos_wide + sin_wide);
  wire [SAMPLE_W-1:0] rot_rounded = round_sat(rot_sum);

  always @(posedge clk) begin
    r3_info_reg <= r2_info_reg;
    if (r2_loop_reg) begin
      r3_w_i_reg <= rot_rounded;
    end
    if (rst) begin
      r3_valid_reg <= 1'b0;
      r3_loop_reg  <= 1'b0;
    end else begin
      r3_valid_reg <= r2_valid_reg;
      r3_loop_reg  <= r2_loop_reg;
    end
  end

  reg                r4_valid_reg;
  reg [  INFO_W-1:0] r4_info_reg;
  reg [SAMPLE_W-1:0] r4_w_i_reg;
  reg [SAMPLE_W-1:0] r4_w_q_reg;

  always @(posedge clk) begin
    r4_info_reg <= r3_info_reg;
    r4_w_i_reg  <= r3_w_i_reg;
    r4_w_q_reg  <= rot_rounded;
    if (rst) begin
      r4_valid_reg <= 1'b0;
    end else begin
      r4_valid_reg <= r3_valid_reg;
    end
  end

  assign m_valid = r4_valid_reg;
  assign m_info  = r4_info_reg;
  assign m_w_i   = r4_w_i_reg;
  assign m_w_q   = r4_w_q_reg;

endmodule
