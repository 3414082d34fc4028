module hhb_acq_peak (
    input  wire               clk,
    input  wire               rst,
    input  wire               clear,
    input  wire        [15:0] threshold,
    input  wire        [15:0] first_index,
    input  wire        [15:0] window_last,
    input  wire               in_valid,
    input  wire signed [30:0] in_corr_re,
    input  wire signed [30:0] in_corr_im,
    input  wire        [31:0] in_energy,
    input  wire               finish,
    output wire               m_uw_valid,
    input  wire               m_uw_ready,
    output wire               found,
    output wire        [15:0] position,
    output wire        [15:0] fraction,
    output wire        [15:0] metric,
    output wire               search_open,
    output wire               answered,
    output wire               busy
);

  `include "hhb_acq_tables.vh"

  localparam integer INDEX_W = 16;
  localparam integer ENERGY_W = 32;
  localparam integer CORR_W = 31;
  localparam integer MAG_W = CORR_W + 3;
  localparam integer MC_W = 34;
  localparam integer GAIN_PROD_W = MAG_W + 16;
  localparam integer THR_PROD_W = ENERGY_W + 16;
  localparam integer CMP_W = MC_W + 17;
  localparam integer PARA_NUM_W = MC_W + 1 + 15;
  localparam integer PARA_DEN_W = MC_W + 2;
  localparam integer METRIC_NUM_W = MC_W + 17;
  localparam [INDEX_W-1:0] INDEX_MAX = 16'hffff;
  localparam [15:0] GAIN_FIX = 16'd39797;
  localparam [15:0] SPAN_EXTRA = 16'd4;
  localparam [15:0] SPAN_MIN = 16'd32;
  localparam [15:0] HALF_SAMPLE = 16'd32768;
  localparam [6:0] BIAS_LAST = 7'd64;
  localparam [GAIN_PROD_W-1:0] GAIN_ROUND = 50'd32768;

  localparam [3:0] ST_SEARCH = 4'd0;
  localparam [3:0] ST_SPAN = 4'd1;
  localparam [3:0] ST_PREP = 4'd2;
  localparam [3:0] ST_START = 4'd3;
  localparam [3:0] ST_WAIT = 4'd4;
  localparam [3:0] ST_LOOKUP = 4'd5;
  localparam [3:0] ST_STEP = 4'd6;
  localparam [3:0] ST_PRODUCT = 4'd7;
  localparam [3:0] ST_PLACE = 4'd8;
  localparam [3:0] ST_ANSWER = 4'd9;
  localparam [3:0] ST_DONE = 4'd10;

  // magnitude
  wire                mag_valid;
  wire [   MAG_W-1:0] mag_value;
  wire [ENERGY_W-1:0] mag_side;
  wire                mag_busy;

  hhb_acq_mag #(
      .IN_W  (CORR_W),
      .SIDE_W(ENERGY_W)
  ) u_mag (
      .clk          (clk),
      .rst          (rst || clear),
      .in_valid     (in_valid),
      .in_x         (in_corr_re),
      .in_y         (in_corr_im),
      .in_side      (in_energy),
      .out_valid    (mag_valid),
      .out_magnitude(mag_value),
      .out_side     (mag_side),
      .busy         (mag_busy)
  );

  // sample index, counted again behind the magnitude as the correlator counts it
  reg [INDEX_W-1:0] mag_index_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      mag_index_reg <= {INDEX_W{1'b0}};
    end else if (mag_valid && mag_index_reg != INDEX_MAX) begin
      mag_index_reg <= mag_index_reg + 16'd1;
    end
  end

  // gain fix and threshold products
  reg                   valid1_reg;
  reg [      MAG_W-1:0] mag1_reg;
  reg [    INDEX_W-1:0] index1_reg;
  reg [   ENERGY_W-1:0] energy1_reg;
  reg                   valid2_reg;
  reg [GAIN_PROD_W-1:0] gain_prod_reg;
  reg [ THR_PROD_W-1:0] thr_prod2_reg;
  reg [    INDEX_W-1:0] index2_reg;
  reg [   ENERGY_W-1:0] energy2_reg;
  reg                   valid3_reg;
  reg [       MC_W-1:0] mc3_reg;
  reg [ THR_PROD_W-1:0] thr_prod3_reg;
  reg [    INDEX_W-1:0] index3_reg;
  reg [   ENERGY_W-1:0] energy3_reg;
  reg                   res_valid_reg;
  reg                   res_cross_reg;
  reg [       MC_W-1:0] res_mc_reg;
  reg [    INDEX_W-1:0] res_index_reg;
  reg [   ENERGY_W-1:0] res_energy_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid1_reg    <= 1'b0;
      valid2_reg    <= 1'b0;
      valid3_reg    <= 1'b0;
      res_valid_reg <= 1'b0;
    end else begin
      valid1_reg    <= mag_valid;
      valid2_reg    <= valid1_reg;
      valid3_reg    <= valid2_reg;
      res_valid_reg <= valid3_reg;
    end
  end

  // the top product bits are zero for every reachable magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GAIN_PROD_W-1:0] gain_rounded = gain_prod_reg + GAIN_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CMP_W-1:0] mc_scaled = {mc3_reg, 17'd0};
  wire [CMP_W-1:0] thr_wide = {{(CMP_W - THR_PROD_W) {1'b0}}, thr_prod3_reg};

  always @(posedge clk) begin
    mag1_reg       <= mag_value;
    index1_reg     <= mag_index_reg;
    energy1_reg    <= mag_side;
    gain_prod_reg  <= mag1_reg * GAIN_FIX;
    thr_prod2_reg  <= energy1_reg * threshold;
    index2_reg     <= index1_reg;
    energy2_reg    <= energy1_reg;
    mc3_reg        <= gain_rounded[MC_W+15:16];
    thr_prod3_reg  <= thr_prod2_reg;
    index3_reg     <= index2_reg;
    energy3_reg    <= energy2_reg;
    res_cross_reg  <= (mc3_reg != {MC_W{1'b0}}) && (mc_scaled >= thr_wide);
    res_mc_reg     <= mc3_reg;
    res_index_reg  <= index3_reg;
    res_energy_reg <= energy3_reg;
  end

  // search and peak confirmation
  reg [3:0] state_reg;
  reg [MC_W-1:0] prev_mc_reg;
  reg [MC_W-1:0] best_mc_reg;
  reg [MC_W-1:0] minus_reg;
  reg [MC_W-1:0] plus_reg;
  reg [INDEX_W-1:0] best_index_reg;
  reg [INDEX_W-1:0] span_last_reg;
  reg [ENERGY_W-1:0] best_energy_reg;
  reg found_reg;
  reg [15:0] position_reg;
  reg [15:0] fraction_reg;
  reg [15:0] metric_reg;

  wire in_window = (res_index_reg >= first_index) && (res_index_reg <= window_last);
  wire better = (res_index_reg <= span_last_reg) && (res_mc_reg > best_mc_reg);

  // the span reaches one word length past the crossing, but never past the window
  // A short word gets at least 32 samples, so that a crossing on the random
  // symbols ahead of it still gives way to its own peak.
  wire [INDEX_W-1:0] span_length = (first_index < SPAN_MIN) ? SPAN_MIN : first_index;
  wire [INDEX_W-1:0] span_reach = res_index_reg + span_length;
  wire [INDEX_W-1:0] span_cap = (span_reach < window_last) ? span_reach : window_last;
  wire after_best = (res_index_reg == best_index_reg + 16'd1);

  // parabola operands
  reg signed [MC_W:0] num_reg;
  reg signed [MC_W+1:0] den_reg;
  reg [MC_W:0] num_abs_reg;

  wire signed [MC_W:0] plus_signed = {1'b0, plus_reg};
  wire signed [MC_W:0] minus_signed = {1'b0, minus_reg};
  wire signed [MC_W+1:0] den_next = {1'b0, best_mc_reg, 1'b0} - {2'b00, minus_reg} -
      {2'b00, plus_reg};
  wire signed [MC_W:0] num_next = plus_signed - minus_signed;

  wire start_divide = (state_reg == ST_START);
  wire para_done;
  wire [15:0] para_quotient;
  wire metric_done;
  wire [15:0] metric_quotient;
  reg para_done_reg;
  reg metric_done_reg;

  hhb_acq_div #(
      .NUM_W(PARA_NUM_W),
      .DEN_W(PARA_DEN_W)
  ) u_para_div (
      .clk     (clk),
      .rst     (rst),
      .start   (start_divide),
      .num     ({num_abs_reg, 15'd0}),
      .den     (den_reg),
      .done    (para_done),
      .quotient(para_quotient)
  );

  hhb_acq_div #(
      .NUM_W(METRIC_NUM_W),
      .DEN_W(ENERGY_W)
  ) u_metric_div (
      .clk     (clk),
      .rst     (rst),
      .start   (start_divide),
      .num     ({best_mc_reg, 17'd0}),
      .den     (best_energy_reg),
      .done    (metric_done),
      .quotient(metric_quotient)
  );

  wire signed [MC_W+1:0] num_abs_wide = {1'b0, num_abs_reg};
  wire [15:0] offset_next = (num_reg == {(MC_W + 1) {1'b0}}) ? 16'd0 :
      (den_reg <= num_abs_wide) ? HALF_SAMPLE : para_quotient;

  // bias correction by table and linear interpolation
  reg [15:0] offset_reg;
  reg [15:0] bias_low_reg;
  reg [15:0] bias_high_reg;
  reg [15:0] bias_step_reg;
  reg [8:0] bias_frac_reg;
  // the interpolation floors away the low nine product bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [24:0] bias_prod_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] bias_index = offset_reg[15:9];
  wire [6:0] bias_next = (bias_index == BIAS_LAST) ? BIAS_LAST : bias_index + 7'd1;
  wire [15:0] correction = bias_low_reg + bias_prod_reg[24:9];
  wire [15:0] base_index = best_index_reg - first_index;

  always @(posedge clk) begin
    if (rst || clear) begin
      state_reg       <= ST_SEARCH;
      prev_mc_reg     <= {MC_W{1'b0}};
      para_done_reg   <= 1'b0;
      metric_done_reg <= 1'b0;
    end else begin
      if (res_valid_reg) begin
        prev_mc_reg <= res_mc_reg;
      end
      case (state_reg)
        ST_SEARCH: begin
          if (finish) begin
            state_reg <= ST_ANSWER;
          end else if (res_valid_reg && in_window && res_cross_reg) begin
            state_reg <= ST_SPAN;
          end else if (res_valid_reg && res_index_reg == window_last) begin
            state_reg <= ST_ANSWER;
          end
        end
        ST_SPAN: begin
          if (finish) begin
            state_reg <= ST_ANSWER;
          end else if (res_valid_reg && res_index_reg == span_last_reg + 16'd1) begin
            state_reg <= ST_PREP;
          end
        end
        ST_PREP:    state_reg <= ST_START;
        ST_START: begin
          para_done_reg   <= 1'b0;
          metric_done_reg <= 1'b0;
          state_reg       <= ST_WAIT;
        end
        ST_WAIT: begin
          if (para_done) begin
            para_done_reg <= 1'b1;
          end
          if (metric_done) begin
            metric_done_reg <= 1'b1;
          end
          if ((para_done || para_done_reg) && (metric_done || metric_done_reg)) begin
            state_reg <= ST_LOOKUP;
          end
        end
        ST_LOOKUP:  state_reg <= ST_STEP;
        ST_STEP:    state_reg <= ST_PRODUCT;
        ST_PRODUCT: state_reg <= ST_PLACE;
        ST_PLACE:   state_reg <= ST_ANSWER;
        ST_ANSWER: begin
          if (m_uw_ready) begin
            state_reg <= ST_DONE;
          end
        end
        default:    state_reg <= ST_DONE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst || clear) begin
      found_reg    <= 1'b0;
      position_reg <= 16'd0;
      fraction_reg <= 16'd0;
      metric_reg   <= 16'd0;
    end else begin
      if (state_reg == ST_SEARCH && res_valid_reg && in_window && res_cross_reg) begin
        best_index_reg  <= res_index_reg;
        best_mc_reg     <= res_mc_reg;
        best_energy_reg <= res_energy_reg;
        minus_reg       <= prev_mc_reg;
        plus_reg        <= {MC_W{1'b0}};
        span_last_reg   <= span_cap + SPAN_EXTRA;
      end
      if (state_reg == ST_SPAN && res_valid_reg) begin
        if (better) begin
          best_index_reg  <= res_index_reg;
          best_mc_reg     <= res_mc_reg;
          best_energy_reg <= res_energy_reg;
          minus_reg       <= prev_mc_reg;
        end else if (after_best) begin
          plus_reg <= res_mc_reg;
        end
      end
      if (state_reg == ST_PREP) begin
        num_reg     <= num_next;
        den_reg     <= den_next;
        num_abs_reg <= num_next[MC_W] ? -num_next : num_next;
      end
      if (state_reg == ST_WAIT) begin
        if (para_done) begin
          offset_reg <= offset_next;
        end
        if (metric_done) begin
          metric_reg <= metric_quotient;
        end
      end
      if (state_reg == ST_LOOKUP) begin
        bias_low_reg  <= acq_bias(bias_index);
        bias_high_reg <= acq_bias(bias_next);
        bias_frac_reg <= offset_reg[8:0];
      end
      if (state_reg == ST_STEP) begin
        bias_step_reg <= bias_high_reg - bias_low_reg;
      end
      if (state_reg == ST_PRODUCT) begin
        bias_prod_reg <= bias_step_reg * bias_frac_reg;
      end
      if (state_reg == ST_PLACE) begin
        found_reg <= 1'b1;
        if (!num_reg[MC_W] || correction == 16'd0) begin
          position_reg <= base_index;
          fraction_reg <= correction;
        end else if (base_index == 16'd0) begin
          position_reg <= 16'd0;
          fraction_reg <= 16'd0;
        end else begin
          position_reg <= base_index - 16'd1;
          fraction_reg <= 16'd0 - correction;
        end
      end
    end
  end

  assign m_uw_valid = (state_reg == ST_ANSWER);
  assign found = found_reg;
  assign position = position_reg;
  assign fraction = fraction_reg;
  assign metric = metric_reg;
  assign search_open = (state_reg == ST_SEARCH) || (state_reg == ST_SPAN);
  assign answered = (state_reg == ST_DONE);
  assign busy = mag_busy || valid1_reg || valid2_reg || valid3_reg || res_valid_reg;

endmodule
