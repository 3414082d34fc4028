`include "hhb_defs.vh"

module hhb_trk_demap #(
    parameter integer INFO_W = 5
) (
    input  wire              clk,
    input  wire              rst,
    input  wire [       1:0] mod,
    input  wire [      15:0] radius_inner,
    input  wire [      15:0] radius_outer,
    input  wire [      15:0] square_inner,
    input  wire [      15:0] square_outer,
    input  wire [      15:0] snr,
    input  wire              s_valid,
    input  wire [INFO_W-1:0] s_info,
    input  wire              s_zero,
    input  wire [      15:0] s_w_i,
    input  wire [      15:0] s_w_q,
    output wire              m_valid,
    output wire [INFO_W-1:0] m_info,
    output wire [      23:0] m_llr
);

  localparam integer SAMPLE_W = 16;
  localparam integer RING_PRODUCT_W = 33;
  localparam integer SCALED_W = 17;
  localparam integer COEF_PRODUCT_W = 34;
  localparam integer PROJ_W = 18;
  localparam integer METRIC_W = 19;
  localparam integer DELTA_W = 20;
  localparam integer LLR_PRODUCT_W = 38;
  localparam integer LLR_SHIFT = 19;
  localparam integer LLR_W = `HHB_LLR_W;
  localparam integer HALF_LABELS = 8;
  localparam integer BITS = 4;
  localparam integer SLOTS = 2 * BITS;
  localparam integer HALF_BITS = 2;
  localparam integer ROUND_SHIFT = 14;
  localparam integer LATENCY = 11;
  localparam integer PHASES = 9;
  localparam signed [RING_PRODUCT_W-1:0] RING_HALF = 33'sd8192;
  localparam signed [COEF_PRODUCT_W:0] PROJ_HALF = 35'sd8192;
  localparam signed [LLR_PRODUCT_W-1:0] LLR_HALF = 38'sd262144;
  localparam signed [LLR_PRODUCT_W-LLR_SHIFT-1:0] LLR_MAX = `HHB_LLR_MAX;
  localparam signed [LLR_PRODUCT_W-LLR_SHIFT-1:0] LLR_MIN = -`HHB_LLR_MAX;
  localparam signed [METRIC_W-1:0] METRIC_UNUSED = {1'b0, {(METRIC_W - 1) {1'b1}}};
  localparam signed [COEF_PRODUCT_W-1:0] NONE = {COEF_PRODUCT_W{1'b0}};

  // point coefficients in Q1.14
  localparam signed [SAMPLE_W-1:0] COS_15 = 16'sd15826;
  localparam signed [SAMPLE_W-1:0] COS_45 = 16'sd11585;
  localparam signed [SAMPLE_W-1:0] COS_75 = 16'sd4240;

  // Every symbol takes two clocks in each shared stage, labels 0 to 7 in the
  // first and labels 8 to 15 in the second. Symbols arrive at least two clocks
  // apart, while markers and zero beats may follow at once and use no stage.
  reg [PHASES-1:0] phase_reg;
  wire compute = s_valid && !s_zero;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= {PHASES{1'b0}};
    end else begin
      phase_reg <= {phase_reg[PHASES-2:0], compute};
    end
  end

  // beat information
  reg                  valid_pipe_reg[0:LATENCY-1];
  reg                  zero_pipe_reg [0:LATENCY-1];
  reg     [INFO_W-1:0] info_pipe_reg [0:LATENCY-1];

  integer              stage;

  always @(posedge clk) begin
    valid_pipe_reg[0] <= s_valid;
    zero_pipe_reg[0]  <= s_zero;
    info_pipe_reg[0]  <= s_info;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      valid_pipe_reg[stage] <= valid_pipe_reg[stage-1];
      zero_pipe_reg[stage]  <= zero_pipe_reg[stage-1];
      info_pipe_reg[stage]  <= info_pipe_reg[stage-1];
    end
    if (rst) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        valid_pipe_reg[stage] <= 1'b0;
      end
    end
  end

  // ring scaling, outer ring first
  reg signed  [      SAMPLE_W-1:0] hold_i_reg;
  reg signed  [      SAMPLE_W-1:0] hold_q_reg;
  reg signed  [RING_PRODUCT_W-1:0] ring_i_reg;
  reg signed  [RING_PRODUCT_W-1:0] ring_q_reg;

  wire signed [      SAMPLE_W-1:0] ring_in_i = compute ? s_w_i : hold_i_reg;
  wire signed [      SAMPLE_W-1:0] ring_in_q = compute ? s_w_q : hold_q_reg;
  wire signed [        SAMPLE_W:0] radius = compute ? {1'b0, radius_outer} : {1'b0, radius_inner};

  always @(posedge clk) begin
    if (compute) begin
      hold_i_reg <= s_w_i;
      hold_q_reg <= s_w_q;
    end
    ring_i_reg <= ring_in_i * radius;
    ring_q_reg <= ring_in_q * radius;
  end

  // every rounded value fits its narrower result
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [SCALED_W-1:0] ring_round;
    input signed [RING_PRODUCT_W-1:0] product;
    reg signed [RING_PRODUCT_W-1:0] shifted;
    begin
      shifted    = (product + RING_HALF) >>> ROUND_SHIFT;
      ring_round = shifted[SCALED_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [SCALED_W-1:0] outer_i_reg;
  reg signed [SCALED_W-1:0] outer_q_reg;
  reg signed [SCALED_W-1:0] inner_i_reg;
  reg signed [SCALED_W-1:0] inner_q_reg;

  always @(posedge clk) begin
    if (phase_reg[0]) begin
      outer_i_reg <= ring_round(ring_i_reg);
      outer_q_reg <= ring_round(ring_q_reg);
    end
    if (phase_reg[1]) begin
      inner_i_reg <= ring_round(ring_i_reg);
      inner_q_reg <= ring_round(ring_q_reg);
    end
  end

  // Projection products. QPSK and 8PSK have both radii at exactly 1.0, so
  // the first half takes every point from the outer-ring values.
  wire                             coef_first = phase_reg[1];
  reg signed  [COEF_PRODUCT_W-1:0] prod_45i_reg;
  reg signed  [COEF_PRODUCT_W-1:0] prod_45q_reg;
  reg signed  [COEF_PRODUCT_W-1:0] prod_15_reg;
  reg signed  [COEF_PRODUCT_W-1:0] prod_75_reg;
  reg signed  [COEF_PRODUCT_W-1:0] axis_i_reg;
  reg signed  [COEF_PRODUCT_W-1:0] axis_q_reg;

  wire signed [      SCALED_W-1:0] coef_i = coef_first ? outer_i_reg : inner_i_reg;
  wire signed [      SCALED_W-1:0] coef_q = coef_first ? outer_q_reg : inner_q_reg;
  wire signed [      SCALED_W-1:0] coef_15 = coef_first ? outer_i_reg : outer_q_reg;
  wire signed [      SCALED_W-1:0] coef_75 = coef_first ? outer_q_reg : outer_i_reg;

  always @(posedge clk) begin
    prod_45i_reg <= coef_i * COS_45;
    prod_45q_reg <= coef_q * COS_45;
    prod_15_reg <= coef_15 * COS_15;
    prod_75_reg <= coef_75 * COS_75;
    axis_i_reg <= {
      {(COEF_PRODUCT_W - SCALED_W - ROUND_SHIFT) {outer_i_reg[SCALED_W-1]}},
      outer_i_reg,
      {ROUND_SHIFT{1'b0}}
    };
    axis_q_reg <= {
      {(COEF_PRODUCT_W - SCALED_W - ROUND_SHIFT) {outer_q_reg[SCALED_W-1]}},
      outer_q_reg,
      {ROUND_SHIFT{1'b0}}
    };
  end

  // projections, eight labels per clock
  // every rounded value fits its narrower result
  /* verilator lint_off UNUSEDSIGNAL */
  function signed [PROJ_W-1:0] project;
    input signed [COEF_PRODUCT_W-1:0] first;
    input first_negative;
    input signed [COEF_PRODUCT_W-1:0] second;
    input second_negative;
    reg signed [COEF_PRODUCT_W:0] first_term;
    reg signed [COEF_PRODUCT_W:0] second_term;
    reg signed [COEF_PRODUCT_W:0] sum;
    begin
      first_term  = first_negative ? -{first[COEF_PRODUCT_W-1], first} : {first[COEF_PRODUCT_W-1], first};
      second_term = second_negative ? -{second[COEF_PRODUCT_W-1], second} : {second[COEF_PRODUCT_W-1], second};
      sum = (first_term + second_term + PROJ_HALF) >>> ROUND_SHIFT;
      project = sum[PROJ_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire                     proj_first = phase_reg[2];
  reg signed  [PROJ_W-1:0] proj_reg                  [0:HALF_LABELS-1];

  // in the second half labels 8 to 11 take i75 and q15, labels 12 to 15 the inner ring
  wire signed [PROJ_W-1:0] proj_apsk                 [0:HALF_LABELS-1];
  wire signed [PROJ_W-1:0] proj_psk8                 [0:HALF_LABELS-1];
  wire signed [PROJ_W-1:0] proj_second               [0:HALF_LABELS-1];

  genvar label;
  generate
    for (label = 0; label < 4; label = label + 1) begin : g_project
      localparam [0:0] FIRST_NEGATIVE = ((label / 2) % 2) == 1;
      localparam [0:0] SECOND_NEGATIVE = (label % 2) == 1;

      assign proj_apsk[label] = project(
          prod_45i_reg, FIRST_NEGATIVE, prod_45q_reg, SECOND_NEGATIVE
      );
      assign proj_apsk[label+4] = project(
          prod_15_reg, FIRST_NEGATIVE, prod_75_reg, SECOND_NEGATIVE
      );
      assign proj_second[label] = project(
          prod_75_reg, FIRST_NEGATIVE, prod_15_reg, SECOND_NEGATIVE
      );
      assign proj_second[label+4] = project(
          prod_45i_reg, FIRST_NEGATIVE, prod_45q_reg, SECOND_NEGATIVE
      );
    end
  endgenerate

  assign proj_psk8[0] = project(prod_45i_reg, 1'b0, prod_45q_reg, 1'b0);
  assign proj_psk8[1] = project(axis_i_reg, 1'b0, NONE, 1'b0);
  assign proj_psk8[2] = project(axis_i_reg, 1'b1, NONE, 1'b0);
  assign proj_psk8[3] = project(prod_45i_reg, 1'b1, prod_45q_reg, 1'b1);
  assign proj_psk8[4] = project(axis_q_reg, 1'b0, NONE, 1'b0);
  assign proj_psk8[5] = project(prod_45i_reg, 1'b0, prod_45q_reg, 1'b1);
  assign proj_psk8[6] = project(prod_45i_reg, 1'b1, prod_45q_reg, 1'b0);
  assign proj_psk8[7] = project(axis_q_reg, 1'b1, NONE, 1'b0);

  integer slot_label;

  always @(posedge clk) begin
    for (slot_label = 0; slot_label < HALF_LABELS; slot_label = slot_label + 1) begin
      if (!proj_first) begin
        proj_reg[slot_label] <= proj_second[slot_label];
      end else if (mod == `HHB_MOD_8PSK) begin
        proj_reg[slot_label] <= proj_psk8[slot_label];
      end else begin
        proj_reg[slot_label] <= proj_apsk[slot_label];
      end
    end
  end

  // metrics, labels beyond the modulation never win
  wire metric_first = phase_reg[3];
  reg signed [METRIC_W-1:0] metric_reg[0:HALF_LABELS-1];

  wire signed [METRIC_W-1:0] square_inner_wide = {{(METRIC_W - SAMPLE_W) {1'b0}}, square_inner};
  wire signed [METRIC_W-1:0] square_outer_wide = {{(METRIC_W - SAMPLE_W) {1'b0}}, square_outer};
  wire apsk = (mod == `HHB_MOD_16APSK);

  generate
    for (label = 0; label < HALF_LABELS; label = label + 1) begin : g_metric
      localparam integer QPSK_LABEL = (label < 4) ? 1 : 0;
      localparam integer OUTER_SECOND = (label < 4) ? 1 : 0;

      wire signed [METRIC_W-1:0] proj_wide = {
        {(METRIC_W - PROJ_W) {proj_reg[label][PROJ_W-1]}}, proj_reg[label]
      };
      wire used = apsk || (metric_first && ((mod == `HHB_MOD_8PSK) ||
          ((mod == `HHB_MOD_QPSK) && (QPSK_LABEL != 0))));
      wire signed [METRIC_W-1:0] square = (apsk && (metric_first || (OUTER_SECOND != 0))) ?
          square_outer_wide : square_inner_wide;

      always @(posedge clk) begin
        metric_reg[label] <= used ? (square - (proj_wide <<< 1)) : METRIC_UNUSED;
      end
    end
  endgenerate

  // minimum over each bit value of eight labels, the all-label minimum goes
  // to bit 3 of the half
  function signed [METRIC_W-1:0] smaller;
    input signed [METRIC_W-1:0] first;
    input signed [METRIC_W-1:0] second;
    begin
      smaller = (second < first) ? second : first;
    end
  endfunction

  wire part_first = phase_reg[4];
  wire signed [METRIC_W-1:0] part[0:SLOTS-1];

  genvar position;
  genvar value;
  generate
    for (position = 0; position < BITS - 1; position = position + 1) begin : g_position
      for (value = 0; value < 2; value = value + 1) begin : g_value
        wire signed [METRIC_W-1:0] member[0:3];
        genvar j;
        for (j = 0; j < 4; j = j + 1) begin : g_member
          localparam integer LABEL_INDEX = ((j >> position) << (position + 1)) | (value << position) |
              (j & ((1 << position) - 1));
          assign member[j] = metric_reg[LABEL_INDEX];
        end
        assign part[2*position+value] = smaller(
            smaller(member[0], member[1]), smaller(member[2], member[3])
        );
      end
    end
  endgenerate

  wire signed [METRIC_W-1:0] half_min = smaller(part[0], part[1]);

  assign part[2*BITS-2] = part_first ? half_min : METRIC_UNUSED;
  assign part[2*BITS-1] = part_first ? METRIC_UNUSED : half_min;

  reg signed [METRIC_W-1:0] part_reg[0:SLOTS-1];
  reg signed [METRIC_W-1:0] min_reg[0:SLOTS-1];

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (part_first) begin
        part_reg[slot] <= part[slot];
      end
      if (phase_reg[5]) begin
        min_reg[slot] <= smaller(part_reg[slot], part[slot]);
      end
    end
  end

  reg signed [DELTA_W-1:0] delta_reg[0:BITS-1];

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_delta
      wire signed [METRIC_W-1:0] min_zero = min_reg[2*bit_index];
      wire signed [METRIC_W-1:0] min_one = min_reg[2*bit_index+1];

      always @(posedge clk) begin
        if (phase_reg[6]) begin
          delta_reg[bit_index] <= {min_one[METRIC_W-1], min_one} - {min_zero[METRIC_W-1], min_zero};
        end
      end
    end
  endgenerate

  // noise scaling, bits 0 and 1 then bits 2 and 3
  wire                            scale_first = phase_reg[7];
  reg signed  [LLR_PRODUCT_W-1:0] scaled_reg                 [0:HALF_BITS-1];
  wire signed [       SAMPLE_W:0] snr_signed = {1'b0, snr};

  generate
    for (bit_index = 0; bit_index < HALF_BITS; bit_index = bit_index + 1) begin : g_scale
      wire signed [DELTA_W-1:0] scale_in = scale_first ? delta_reg[bit_index] :
          delta_reg[bit_index+HALF_BITS];

      always @(posedge clk) begin
        scaled_reg[bit_index] <= scale_in * snr_signed;
      end
    end
  endgenerate

  // rounding, saturation and lane order
  // every rounded value fits its narrower result
  /* verilator lint_off UNUSEDSIGNAL */
  function [LLR_W-1:0] llr_round;
    input signed [LLR_PRODUCT_W-1:0] product;
    reg signed [LLR_PRODUCT_W-1:0] shifted;
    reg signed [LLR_PRODUCT_W-LLR_SHIFT-1:0] narrow;
    begin
      shifted = (product + LLR_HALF) >>> LLR_SHIFT;
      narrow  = shifted[LLR_PRODUCT_W-LLR_SHIFT-1:0];
      if (narrow > LLR_MAX) begin
        llr_round = LLR_MAX[LLR_W-1:0];
      end else if (narrow < LLR_MIN) begin
        llr_round = LLR_MIN[LLR_W-1:0];
      end else begin
        llr_round = narrow[LLR_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [LLR_W-1:0] llr_low_reg [0:HALF_BITS-1];
  wire [LLR_W-1:0] llr_position[     0:BITS-1];

  generate
    for (bit_index = 0; bit_index < HALF_BITS; bit_index = bit_index + 1) begin : g_round
      wire [LLR_W-1:0] rounded = llr_round(scaled_reg[bit_index]);

      always @(posedge clk) begin
        if (phase_reg[8]) begin
          llr_low_reg[bit_index] <= rounded;
        end
      end

      assign llr_position[bit_index] = llr_low_reg[bit_index];
      assign llr_position[bit_index+HALF_BITS] = rounded;
    end
  endgenerate

  // label bit b0 is the most significant label bit, so lane i reads position m - 1 - i
  reg [23:0] llr_reg;

  always @(posedge clk) begin
    if (zero_pipe_reg[LATENCY-2]) begin
      llr_reg <= 24'd0;
    end else begin
      case (mod)
        `HHB_MOD_8PSK: llr_reg <= {6'd0, llr_position[0], llr_position[1], llr_position[2]};
        `HHB_MOD_16APSK:
        llr_reg <= {llr_position[0], llr_position[1], llr_position[2], llr_position[3]};
        default: llr_reg <= {12'd0, llr_position[0], llr_position[1]};
      endcase
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];
  assign m_info  = info_pipe_reg[LATENCY-1];
  assign m_llr   = llr_reg;

endmodule
