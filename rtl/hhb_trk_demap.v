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
  localparam integer SCALED_W = 18;
  localparam integer COEF_PRODUCT_W = 34;
  localparam integer PROJ_W = 18;
  localparam integer METRIC_W = 20;
  localparam integer DELTA_W = 21;
  localparam integer LLR_PRODUCT_W = 38;
  localparam integer LLR_SHIFT = 19;
  localparam integer LLR_W = `HHB_LLR_W;
  localparam integer LABELS = 16;
  localparam integer BITS = 4;
  localparam integer SET = 8;
  localparam integer ROUND_SHIFT = 14;
  localparam signed [RING_PRODUCT_W-1:0] RING_HALF = 33'sd8192;
  localparam signed [COEF_PRODUCT_W:0] PROJ_HALF = 35'sd8192;
  localparam signed [LLR_PRODUCT_W-1:0] LLR_HALF = 38'sd262144;
  localparam signed [LLR_PRODUCT_W-LLR_SHIFT-1:0] LLR_MAX = `HHB_LLR_MAX;
  localparam signed [LLR_PRODUCT_W-LLR_SHIFT-1:0] LLR_MIN = -`HHB_LLR_MAX;
  localparam signed [METRIC_W-1:0] METRIC_UNUSED = {1'b0, {(METRIC_W - 1) {1'b1}}};

  // point coefficients in Q1.14
  localparam signed [SAMPLE_W-1:0] COS_15 = 16'sd15826;
  localparam signed [SAMPLE_W-1:0] COS_45 = 16'sd11585;
  localparam signed [SAMPLE_W-1:0] COS_75 = 16'sd4240;

  // ring scaling
  reg                              m1_valid_reg;
  reg         [        INFO_W-1:0] m1_info_reg;
  reg                              m1_zero_reg;
  reg signed  [RING_PRODUCT_W-1:0] m1_inner_i_reg;
  reg signed  [RING_PRODUCT_W-1:0] m1_inner_q_reg;
  reg signed  [RING_PRODUCT_W-1:0] m1_outer_i_reg;
  reg signed  [RING_PRODUCT_W-1:0] m1_outer_q_reg;

  wire signed [      SAMPLE_W-1:0] w_i = s_w_i;
  wire signed [      SAMPLE_W-1:0] w_q = s_w_q;
  wire signed [        SAMPLE_W:0] inner_signed = {1'b0, radius_inner};
  wire signed [        SAMPLE_W:0] outer_signed = {1'b0, radius_outer};

  always @(posedge clk) begin
    m1_info_reg    <= s_info;
    m1_zero_reg    <= s_zero;
    m1_inner_i_reg <= w_i * inner_signed;
    m1_inner_q_reg <= w_q * inner_signed;
    m1_outer_i_reg <= w_i * outer_signed;
    m1_outer_q_reg <= w_q * outer_signed;
    if (rst) begin
      m1_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= s_valid;
    end
  end

  reg                       m2_valid_reg;
  reg        [  INFO_W-1:0] m2_info_reg;
  reg                       m2_zero_reg;
  reg signed [SCALED_W-1:0] m2_inner_i_reg;
  reg signed [SCALED_W-1:0] m2_inner_q_reg;
  reg signed [SCALED_W-1:0] m2_outer_i_reg;
  reg signed [SCALED_W-1:0] m2_outer_q_reg;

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

  always @(posedge clk) begin
    m2_info_reg    <= m1_info_reg;
    m2_zero_reg    <= m1_zero_reg;
    m2_inner_i_reg <= ring_round(m1_inner_i_reg);
    m2_inner_q_reg <= ring_round(m1_inner_q_reg);
    m2_outer_i_reg <= ring_round(m1_outer_i_reg);
    m2_outer_q_reg <= ring_round(m1_outer_q_reg);
    if (rst) begin
      m2_valid_reg <= 1'b0;
    end else begin
      m2_valid_reg <= m1_valid_reg;
    end
  end

  // projection products
  reg                             m3_valid_reg;
  reg        [        INFO_W-1:0] m3_info_reg;
  reg                             m3_zero_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_a_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_b_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_ei_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_eq_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_i15_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_i45_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_i75_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_q15_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_q45_reg;
  reg signed [COEF_PRODUCT_W-1:0] m3_q75_reg;

  always @(posedge clk) begin
    m3_info_reg <= m2_info_reg;
    m3_zero_reg <= m2_zero_reg;
    m3_a_reg <= m2_inner_i_reg * COS_45;
    m3_b_reg <= m2_inner_q_reg * COS_45;
    m3_ei_reg <= {
      {(COEF_PRODUCT_W - SCALED_W - ROUND_SHIFT) {m2_inner_i_reg[SCALED_W-1]}},
      m2_inner_i_reg,
      {ROUND_SHIFT{1'b0}}
    };
    m3_eq_reg <= {
      {(COEF_PRODUCT_W - SCALED_W - ROUND_SHIFT) {m2_inner_q_reg[SCALED_W-1]}},
      m2_inner_q_reg,
      {ROUND_SHIFT{1'b0}}
    };
    m3_i15_reg <= m2_outer_i_reg * COS_15;
    m3_i45_reg <= m2_outer_i_reg * COS_45;
    m3_i75_reg <= m2_outer_i_reg * COS_75;
    m3_q15_reg <= m2_outer_q_reg * COS_15;
    m3_q45_reg <= m2_outer_q_reg * COS_45;
    m3_q75_reg <= m2_outer_q_reg * COS_75;
    if (rst) begin
      m3_valid_reg <= 1'b0;
    end else begin
      m3_valid_reg <= m2_valid_reg;
    end
  end

  // projections per label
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

  localparam signed [COEF_PRODUCT_W-1:0] NONE = {COEF_PRODUCT_W{1'b0}};

  reg                     m4_valid_reg;
  reg        [INFO_W-1:0] m4_info_reg;
  reg                     m4_zero_reg;
  reg signed [PROJ_W-1:0] m4_proj_reg  [0:LABELS-1];

  always @(posedge clk) begin
    m4_info_reg <= m3_info_reg;
    m4_zero_reg <= m3_zero_reg;
    case (mod)
      `HHB_MOD_8PSK: begin
        m4_proj_reg[0] <= project(m3_a_reg, 1'b0, m3_b_reg, 1'b0);
        m4_proj_reg[1] <= project(m3_ei_reg, 1'b0, NONE, 1'b0);
        m4_proj_reg[2] <= project(m3_ei_reg, 1'b1, NONE, 1'b0);
        m4_proj_reg[3] <= project(m3_a_reg, 1'b1, m3_b_reg, 1'b1);
        m4_proj_reg[4] <= project(m3_eq_reg, 1'b0, NONE, 1'b0);
        m4_proj_reg[5] <= project(m3_a_reg, 1'b0, m3_b_reg, 1'b1);
        m4_proj_reg[6] <= project(m3_a_reg, 1'b1, m3_b_reg, 1'b0);
        m4_proj_reg[7] <= project(m3_eq_reg, 1'b1, NONE, 1'b0);
      end
      `HHB_MOD_16APSK: begin
        m4_proj_reg[0] <= project(m3_i45_reg, 1'b0, m3_q45_reg, 1'b0);
        m4_proj_reg[1] <= project(m3_i45_reg, 1'b0, m3_q45_reg, 1'b1);
        m4_proj_reg[2] <= project(m3_i45_reg, 1'b1, m3_q45_reg, 1'b0);
        m4_proj_reg[3] <= project(m3_i45_reg, 1'b1, m3_q45_reg, 1'b1);
        m4_proj_reg[4] <= project(m3_i15_reg, 1'b0, m3_q75_reg, 1'b0);
        m4_proj_reg[5] <= project(m3_i15_reg, 1'b0, m3_q75_reg, 1'b1);
        m4_proj_reg[6] <= project(m3_i15_reg, 1'b1, m3_q75_reg, 1'b0);
        m4_proj_reg[7] <= project(m3_i15_reg, 1'b1, m3_q75_reg, 1'b1);
      end
      default: begin
        m4_proj_reg[0] <= project(m3_a_reg, 1'b0, m3_b_reg, 1'b0);
        m4_proj_reg[1] <= project(m3_a_reg, 1'b0, m3_b_reg, 1'b1);
        m4_proj_reg[2] <= project(m3_a_reg, 1'b1, m3_b_reg, 1'b0);
        m4_proj_reg[3] <= project(m3_a_reg, 1'b1, m3_b_reg, 1'b1);
        m4_proj_reg[4] <= project(NONE, 1'b0, NONE, 1'b0);
        m4_proj_reg[5] <= project(NONE, 1'b0, NONE, 1'b0);
        m4_proj_reg[6] <= project(NONE, 1'b0, NONE, 1'b0);
        m4_proj_reg[7] <= project(NONE, 1'b0, NONE, 1'b0);
      end
    endcase
    m4_proj_reg[8]  <= project(m3_i75_reg, 1'b0, m3_q15_reg, 1'b0);
    m4_proj_reg[9]  <= project(m3_i75_reg, 1'b0, m3_q15_reg, 1'b1);
    m4_proj_reg[10] <= project(m3_i75_reg, 1'b1, m3_q15_reg, 1'b0);
    m4_proj_reg[11] <= project(m3_i75_reg, 1'b1, m3_q15_reg, 1'b1);
    m4_proj_reg[12] <= project(m3_a_reg, 1'b0, m3_b_reg, 1'b0);
    m4_proj_reg[13] <= project(m3_a_reg, 1'b0, m3_b_reg, 1'b1);
    m4_proj_reg[14] <= project(m3_a_reg, 1'b1, m3_b_reg, 1'b0);
    m4_proj_reg[15] <= project(m3_a_reg, 1'b1, m3_b_reg, 1'b1);
    if (rst) begin
      m4_valid_reg <= 1'b0;
    end else begin
      m4_valid_reg <= m3_valid_reg;
    end
  end

  // metrics, labels beyond the modulation never win
  reg m5_valid_reg;
  reg [INFO_W-1:0] m5_info_reg;
  reg m5_zero_reg;
  reg signed [METRIC_W-1:0] m5_metric_reg[0:LABELS-1];

  wire signed [METRIC_W-1:0] square_inner_wide = {{(METRIC_W - SAMPLE_W) {1'b0}}, square_inner};
  wire signed [METRIC_W-1:0] square_outer_wide = {{(METRIC_W - SAMPLE_W) {1'b0}}, square_outer};

  genvar label;
  generate
    for (label = 0; label < LABELS; label = label + 1) begin : g_metric
      localparam integer OUTER_LABEL = (label < 12) ? 1 : 0;
      localparam integer QPSK_LABEL = (label < 4) ? 1 : 0;
      localparam integer PSK8_LABEL = (label < 8) ? 1 : 0;

      wire signed [METRIC_W-1:0] proj_wide = {
        {(METRIC_W - PROJ_W) {m4_proj_reg[label][PROJ_W-1]}}, m4_proj_reg[label]
      };
      wire used = (mod == `HHB_MOD_16APSK) || ((mod == `HHB_MOD_8PSK) && (PSK8_LABEL != 0)) ||
          ((mod == `HHB_MOD_QPSK) && (QPSK_LABEL != 0));
      wire signed [METRIC_W-1:0] square = ((mod == `HHB_MOD_16APSK) && (OUTER_LABEL != 0)) ?
          square_outer_wide : square_inner_wide;

      always @(posedge clk) begin
        m5_metric_reg[label] <= used ? (square - (proj_wide <<< 1)) : METRIC_UNUSED;
      end
    end
  endgenerate

  always @(posedge clk) begin
    m5_info_reg <= m4_info_reg;
    m5_zero_reg <= m4_zero_reg;
    if (rst) begin
      m5_valid_reg <= 1'b0;
    end else begin
      m5_valid_reg <= m4_valid_reg;
    end
  end

  // minimum over each bit value, two levels then the last level
  function signed [METRIC_W-1:0] smaller;
    input signed [METRIC_W-1:0] first;
    input signed [METRIC_W-1:0] second;
    begin
      smaller = (second < first) ? second : first;
    end
  endfunction

  reg                       m6_valid_reg;
  reg        [  INFO_W-1:0] m6_info_reg;
  reg                       m6_zero_reg;
  reg signed [METRIC_W-1:0] m6_low_reg   [0:2*BITS-1];
  reg signed [METRIC_W-1:0] m6_high_reg  [0:2*BITS-1];

  genvar position;
  genvar value;
  generate
    for (position = 0; position < BITS; position = position + 1) begin : g_position
      for (value = 0; value < 2; value = value + 1) begin : g_value
        localparam integer SLOT = 2 * position + value;
        wire signed [METRIC_W-1:0] member[0:SET-1];
        genvar j;
        for (j = 0; j < SET; j = j + 1) begin : g_member
          localparam integer LABEL_INDEX = ((j >> position) << (position + 1)) | (value << position) |
              (j & ((1 << position) - 1));
          assign member[j] = m5_metric_reg[LABEL_INDEX];
        end

        wire signed [METRIC_W-1:0] pair_min[0:SET/2-1];
        for (j = 0; j < SET / 2; j = j + 1) begin : g_pair
          assign pair_min[j] = smaller(member[2*j], member[2*j+1]);
        end

        wire signed [METRIC_W-1:0] low_min = smaller(pair_min[0], pair_min[1]);
        wire signed [METRIC_W-1:0] high_min = smaller(pair_min[2], pair_min[3]);

        always @(posedge clk) begin
          m6_low_reg[SLOT]  <= low_min;
          m6_high_reg[SLOT] <= high_min;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    m6_info_reg <= m5_info_reg;
    m6_zero_reg <= m5_zero_reg;
    if (rst) begin
      m6_valid_reg <= 1'b0;
    end else begin
      m6_valid_reg <= m5_valid_reg;
    end
  end

  reg                      m7_valid_reg;
  reg        [ INFO_W-1:0] m7_info_reg;
  reg                      m7_zero_reg;
  reg signed [DELTA_W-1:0] m7_delta_reg [0:BITS-1];

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_delta
      wire signed [METRIC_W-1:0] min_zero = smaller(
          m6_low_reg[2*bit_index], m6_high_reg[2*bit_index]
      );
      wire signed [METRIC_W-1:0] min_one = smaller(
          m6_low_reg[2*bit_index+1], m6_high_reg[2*bit_index+1]
      );

      always @(posedge clk) begin
        m7_delta_reg[bit_index] <= {min_one[METRIC_W-1], min_one} - {min_zero[METRIC_W-1], min_zero};
      end
    end
  endgenerate

  always @(posedge clk) begin
    m7_info_reg <= m6_info_reg;
    m7_zero_reg <= m6_zero_reg;
    if (rst) begin
      m7_valid_reg <= 1'b0;
    end else begin
      m7_valid_reg <= m6_valid_reg;
    end
  end

  // noise scaling
  reg                             m8_valid_reg;
  reg         [       INFO_W-1:0] m8_info_reg;
  reg                             m8_zero_reg;
  reg signed  [LLR_PRODUCT_W-1:0] m8_product_reg           [0:BITS-1];

  wire signed [       SAMPLE_W:0] snr_signed = {1'b0, snr};

  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_scale
      always @(posedge clk) begin
        m8_product_reg[bit_index] <= m7_delta_reg[bit_index] * snr_signed;
      end
    end
  endgenerate

  always @(posedge clk) begin
    m8_info_reg <= m7_info_reg;
    m8_zero_reg <= m7_zero_reg;
    if (rst) begin
      m8_valid_reg <= 1'b0;
    end else begin
      m8_valid_reg <= m7_valid_reg;
    end
  end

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

  reg               m9_valid_reg;
  reg  [INFO_W-1:0] m9_info_reg;
  reg  [      23:0] m9_llr_reg;

  wire [ LLR_W-1:0] llr_position [0:BITS-1];

  generate
    for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin : g_round
      assign llr_position[bit_index] = llr_round(m8_product_reg[bit_index]);
    end
  endgenerate

  // label bit b0 is the most significant label bit, so lane i reads position m - 1 - i
  always @(posedge clk) begin
    m9_info_reg <= m8_info_reg;
    if (m8_zero_reg) begin
      m9_llr_reg <= 24'd0;
    end else begin
      case (mod)
        `HHB_MOD_8PSK: m9_llr_reg <= {6'd0, llr_position[0], llr_position[1], llr_position[2]};
        `HHB_MOD_16APSK:
        m9_llr_reg <= {llr_position[0], llr_position[1], llr_position[2], llr_position[3]};
        default: m9_llr_reg <= {12'd0, llr_position[0], llr_position[1]};
      endcase
    end
    if (rst) begin
      m9_valid_reg <= 1'b0;
    end else begin
      m9_valid_reg <= m8_valid_reg;
    end
  end

  assign m_valid = m9_valid_reg;
  assign m_info  = m9_info_reg;
  assign m_llr   = m9_llr_reg;

endmodule
