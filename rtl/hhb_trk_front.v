module hhb_trk_front #(
    parameter integer INFO_W = 5
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_valid,
    input  wire [INFO_W-1:0] s_info,
    input  wire              s_skip,
    input  wire [      31:0] s_data,
    input  wire [      15:0] inv_amp,
    input  wire [      19:0] ring_threshold,
    input  wire [      15:0] k1,
    input  wire [      15:0] k2,
    output wire              m_valid,
    output wire [INFO_W-1:0] m_info,
    output wire [      15:0] m_yn_i,
    output wire [      15:0] m_yn_q,
    output wire [      15:0] m_angle,
    output wire              m_outer,
    output wire [      16:0] m_gain_prop,
    output wire [      16:0] m_gain_integ
);

  `include "gen/hhb_trk_tables.vh"

  localparam integer SAMPLE_W = 16;
  localparam integer PRODUCT_W = 33;
  localparam integer NORM_SHIFT = 12;
  localparam integer CORDIC_W = 20;
  localparam integer ANGLE_W = 18;
  localparam integer STEPS = 16;
  localparam integer STAGES = STEPS / 2;
  localparam [ANGLE_W-1:0] HALF_CYCLE = 18'h20000;
  localparam signed [PRODUCT_W-1:0] NORM_HALF = 33'sd2048;
  localparam signed [PRODUCT_W-1:0] SAMPLE_MAX = 33'sd32767;
  localparam signed [PRODUCT_W-1:0] SAMPLE_MIN = -33'sd32768;
  localparam integer WEIGHT_PRODUCT_W = 35;
  localparam integer WEIGHT_W = 13;
  localparam integer WEIGHT_SHIFT = 16;
  localparam integer GAIN_PRODUCT_W = 29;
  localparam integer GAIN_W = 17;
  localparam integer GAIN_SHIFT = 12;
  localparam [15:0] WEIGHT_GAIN = TRK_WEIGHT_GAIN[15:0];
  localparam [WEIGHT_W-1:0] WEIGHT_MAX = 13'd8191;
  localparam [WEIGHT_PRODUCT_W-1:0] WEIGHT_HALF = 35'd32768;
  localparam [GAIN_PRODUCT_W-1:0] GAIN_HALF = 29'd2048;

  // Amplitude normalization, one multiplier with I in the first clock and Q
  // in the second. Symbols arrive at least two clocks apart, and markers and
  // zero beats need no product.
  wire                        compute = s_valid && !s_skip;
  reg         [ SAMPLE_W-1:0] hold_q_reg;
  reg                         prod_valid_reg;
  reg                         prod_skip_reg;
  reg         [   INFO_W-1:0] prod_info_reg;
  reg signed  [PRODUCT_W-1:0] prod_reg;

  wire signed [ SAMPLE_W-1:0] in_i = s_data[15:0];
  wire signed [ SAMPLE_W-1:0] norm_operand = compute ? in_i : hold_q_reg;
  wire signed [   SAMPLE_W:0] inv_amp_signed = {1'b0, inv_amp};

  always @(posedge clk) begin
    if (compute) begin
      hold_q_reg <= s_data[31:16];
    end
    prod_info_reg <= s_info;
    prod_skip_reg <= s_skip;
    prod_reg      <= norm_operand * inv_amp_signed;
    if (rst) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= s_valid;
    end
  end

  function [SAMPLE_W-1:0] round_sat;
    input signed [PRODUCT_W-1:0] product;
    reg signed [PRODUCT_W-1:0] shifted;
    begin
      shifted = (product + NORM_HALF) >>> NORM_SHIFT;
      if (shifted > SAMPLE_MAX) begin
        round_sat = 16'h7fff;
      end else if (shifted < SAMPLE_MIN) begin
        round_sat = 16'h8000;
      end else begin
        round_sat = shifted[SAMPLE_W-1:0];
      end
    end
  endfunction

  // the q product is rounded straight into the cordic input
  reg                 norm_valid_reg;
  reg                 norm_skip_reg;
  reg  [  INFO_W-1:0] norm_info_reg;
  reg  [SAMPLE_W-1:0] norm_i_reg;

  wire [SAMPLE_W-1:0] norm_rounded = round_sat(prod_reg);
  wire [SAMPLE_W-1:0] norm_q = norm_rounded;

  always @(posedge clk) begin
    norm_info_reg <= prod_info_reg;
    norm_skip_reg <= prod_skip_reg;
    if (prod_valid_reg && !prod_skip_reg) begin
      norm_i_reg <= norm_rounded;
    end
    if (rst) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= prod_valid_reg;
    end
  end

  // cordic, stage 0 folds the left half-plane onto the right one
  reg valid_reg[0:STEPS];
  reg [INFO_W-1:0] info_reg[0:STEPS];
  reg [STEPS:0] turn_reg;
  reg [SAMPLE_W-1:0] yn_i_reg;
  reg [SAMPLE_W-1:0] yn_q_reg;
  reg signed [CORDIC_W-1:0] x_reg;
  reg signed [CORDIC_W-1:0] y_reg;
  reg [ANGLE_W-1:0] z_reg;

  wire signed [CORDIC_W-1:0] norm_i_wide = {
    {(CORDIC_W - SAMPLE_W) {norm_i_reg[SAMPLE_W-1]}}, norm_i_reg
  };
  wire signed [CORDIC_W-1:0] norm_q_wide = {{(CORDIC_W - SAMPLE_W) {norm_q[SAMPLE_W-1]}}, norm_q};

  integer beat;

  always @(posedge clk) begin
    info_reg[0] <= norm_info_reg;
    for (beat = 0; beat < STEPS; beat = beat + 1) begin
      info_reg[beat+1] <= info_reg[beat];
    end
    yn_i_reg <= norm_i_reg;
    yn_q_reg <= norm_q;
    if (norm_i_reg[SAMPLE_W-1]) begin
      x_reg <= -(norm_i_wide <<< 2);
      y_reg <= -(norm_q_wide <<< 2);
      z_reg <= HALF_CYCLE;
    end else begin
      x_reg <= norm_i_wide <<< 2;
      y_reg <= norm_q_wide <<< 2;
      z_reg <= {ANGLE_W{1'b0}};
    end
    if (rst) begin
      turn_reg <= {(STEPS + 1) {1'b0}};
      for (beat = 0; beat <= STEPS; beat = beat + 1) begin
        valid_reg[beat] <= 1'b0;
      end
    end else begin
      turn_reg <= {turn_reg[STEPS-1:0], norm_valid_reg && !norm_skip_reg};
      valid_reg[0] <= norm_valid_reg;
      for (beat = 0; beat < STEPS; beat = beat + 1) begin
        valid_reg[beat+1] <= valid_reg[beat];
      end
    end
  end

  // Each stage runs steps 2k and 2k + 1 on one symbol in two clocks, which
  // symbols at least two clocks apart allow. Markers and zero beats take no
  // stage and need no angle, so they may follow a symbol at once.
  reg [SAMPLE_W-1:0] stage_yn_i_reg[0:STAGES-1];
  reg [SAMPLE_W-1:0] stage_yn_q_reg[0:STAGES-1];
  reg signed [CORDIC_W-1:0] stage_x_reg[0:STAGES-1];
  reg signed [CORDIC_W-1:0] stage_y_reg[0:STAGES-1];
  reg [ANGLE_W-1:0] stage_z_reg[0:STAGES-1];

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire first = turn_reg[2*stage];
      wire signed [CORDIC_W-1:0] x_in;
      wire signed [CORDIC_W-1:0] y_in;
      wire [ANGLE_W-1:0] z_in;
      wire [SAMPLE_W-1:0] yn_i_in;
      wire [SAMPLE_W-1:0] yn_q_in;

      if (stage == 0) begin : g_entry
        assign x_in = first ? x_reg : stage_x_reg[stage];
        assign y_in = first ? y_reg : stage_y_reg[stage];
        assign z_in = first ? z_reg : stage_z_reg[stage];
        assign yn_i_in = first ? yn_i_reg : stage_yn_i_reg[stage];
        assign yn_q_in = first ? yn_q_reg : stage_yn_q_reg[stage];
      end else begin : g_chain
        assign x_in = first ? stage_x_reg[stage-1] : stage_x_reg[stage];
        assign y_in = first ? stage_y_reg[stage-1] : stage_y_reg[stage];
        assign z_in = first ? stage_z_reg[stage-1] : stage_z_reg[stage];
        assign yn_i_in = first ? stage_yn_i_reg[stage-1] : stage_yn_i_reg[stage];
        assign yn_q_in = first ? stage_yn_q_reg[stage-1] : stage_yn_q_reg[stage];
      end

      wire signed [CORDIC_W-1:0] x_shift = first ? (x_in >>> (2 * stage)) : (x_in >>> (2 * stage + 1));
      wire signed [CORDIC_W-1:0] y_shift = first ? (y_in >>> (2 * stage)) : (y_in >>> (2 * stage + 1));
      wire [ANGLE_W-1:0] atan = first ? trk_cordic_atan(2 * stage) : trk_cordic_atan(2 * stage + 1);

      always @(posedge clk) begin
        stage_yn_i_reg[stage] <= yn_i_in;
        stage_yn_q_reg[stage] <= yn_q_in;
        if (!y_in[CORDIC_W-1]) begin
          stage_x_reg[stage] <= x_in + y_shift;
          stage_y_reg[stage] <= y_in - x_shift;
          stage_z_reg[stage] <= z_in + atan;
        end else begin
          stage_x_reg[stage] <= x_in - y_shift;
          stage_y_reg[stage] <= y_in + x_shift;
          stage_z_reg[stage] <= z_in - atan;
        end
      end
    end
  endgenerate

  // angle rounding and ring decision
  reg                         out_valid_reg;
  reg                         out_compute_reg;
  reg  [          INFO_W-1:0] out_info_reg;
  reg  [        SAMPLE_W-1:0] out_yn_i_reg;
  reg  [        SAMPLE_W-1:0] out_yn_q_reg;
  reg  [        SAMPLE_W-1:0] out_angle_reg;
  reg                         out_outer_reg;
  reg  [WEIGHT_PRODUCT_W-1:0] out_weight_prod_reg;

  // two guard bits fall away after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         ANGLE_W-1:0] angle_rounded = stage_z_reg[STAGES-1] + 18'd2;
  /* verilator lint_on UNUSEDSIGNAL */

  // the cordic leaves x non-negative, so its sign bit is dropped
  wire [        CORDIC_W-2:0] magnitude = stage_x_reg[STAGES-1][CORDIC_W-2:0];

  always @(posedge clk) begin
    out_info_reg        <= info_reg[STEPS];
    out_yn_i_reg        <= stage_yn_i_reg[STAGES-1];
    out_yn_q_reg        <= stage_yn_q_reg[STAGES-1];
    out_angle_reg       <= angle_rounded[ANGLE_W-1:2];
    out_outer_reg       <= (stage_x_reg[STAGES-1] >= $signed(ring_threshold));
    out_weight_prod_reg <= magnitude * WEIGHT_GAIN;
    if (rst) begin
      out_valid_reg   <= 1'b0;
      out_compute_reg <= 1'b0;
    end else begin
      out_valid_reg   <= valid_reg[STEPS];
      out_compute_reg <= turn_reg[STEPS];
    end
  end

  // loop gains weighted by the symbol magnitude
  reg weight_valid_reg;
  reg weight_compute_reg;
  reg [INFO_W-1:0] weight_info_reg;
  reg [SAMPLE_W-1:0] weight_yn_i_reg;
  reg [SAMPLE_W-1:0] weight_yn_q_reg;
  reg [SAMPLE_W-1:0] weight_angle_reg;
  reg weight_outer_reg;
  reg [WEIGHT_W-1:0] weight_reg;

  // the product stays below 2^35 and the weight is clamped below 2^13
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WEIGHT_PRODUCT_W-1:0] weight_rounded = (out_weight_prod_reg + WEIGHT_HALF) >> WEIGHT_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */
  wire weight_clamp = (weight_rounded > {{(WEIGHT_PRODUCT_W - WEIGHT_W) {1'b0}}, WEIGHT_MAX});

  always @(posedge clk) begin
    weight_info_reg  <= out_info_reg;
    weight_yn_i_reg  <= out_yn_i_reg;
    weight_yn_q_reg  <= out_yn_q_reg;
    weight_angle_reg <= out_angle_reg;
    weight_outer_reg <= out_outer_reg;
    if (out_compute_reg) begin
      weight_reg <= weight_clamp ? WEIGHT_MAX : weight_rounded[WEIGHT_W-1:0];
    end
    if (rst) begin
      weight_valid_reg   <= 1'b0;
      weight_compute_reg <= 1'b0;
    end else begin
      weight_valid_reg   <= out_valid_reg;
      weight_compute_reg <= out_compute_reg;
    end
  end

  // one gain multiplier, K1 in the first clock and K2 in the second
  reg                       gain_valid_reg;
  reg                       gain_compute_reg;
  reg  [        INFO_W-1:0] gain_info_reg;
  reg  [      SAMPLE_W-1:0] gain_yn_i_reg;
  reg  [      SAMPLE_W-1:0] gain_yn_q_reg;
  reg  [      SAMPLE_W-1:0] gain_angle_reg;
  reg                       gain_outer_reg;
  reg  [GAIN_PRODUCT_W-1:0] gain_prod_reg;

  wire [              15:0] gain_operand = weight_compute_reg ? k1 : k2;

  always @(posedge clk) begin
    gain_info_reg  <= weight_info_reg;
    gain_yn_i_reg  <= weight_yn_i_reg;
    gain_yn_q_reg  <= weight_yn_q_reg;
    gain_angle_reg <= weight_angle_reg;
    gain_outer_reg <= weight_outer_reg;
    gain_prod_reg  <= gain_operand * weight_reg;
    if (rst) begin
      gain_valid_reg   <= 1'b0;
      gain_compute_reg <= 1'b0;
    end else begin
      gain_valid_reg   <= weight_valid_reg;
      gain_compute_reg <= weight_compute_reg;
    end
  end

  // The proportional gain is registered here, while the integral gain is
  // rounded from the second product in the clock the symbol leaves.
  reg                       last_valid_reg;
  reg  [        INFO_W-1:0] last_info_reg;
  reg  [      SAMPLE_W-1:0] last_yn_i_reg;
  reg  [      SAMPLE_W-1:0] last_yn_q_reg;
  reg  [      SAMPLE_W-1:0] last_angle_reg;
  reg                       last_outer_reg;
  reg  [        GAIN_W-1:0] last_prop_reg;

  // the rounded gains fit 17 bits because the weight stays below 2^13
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAIN_PRODUCT_W-1:0] gain_rounded = (gain_prod_reg + GAIN_HALF) >> GAIN_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    last_info_reg  <= gain_info_reg;
    last_yn_i_reg  <= gain_yn_i_reg;
    last_yn_q_reg  <= gain_yn_q_reg;
    last_angle_reg <= gain_angle_reg;
    last_outer_reg <= gain_outer_reg;
    if (gain_compute_reg) begin
      last_prop_reg <= gain_rounded[GAIN_W-1:0];
    end
    if (rst) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= gain_valid_reg;
    end
  end

  assign m_valid      = last_valid_reg;
  assign m_info       = last_info_reg;
  assign m_yn_i       = last_yn_i_reg;
  assign m_yn_q       = last_yn_q_reg;
  assign m_angle      = last_angle_reg;
  assign m_outer      = last_outer_reg;
  assign m_gain_prop  = last_prop_reg;
  assign m_gain_integ = gain_rounded[GAIN_W-1:0];

endmodule
