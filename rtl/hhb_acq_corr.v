module hhb_acq_corr #(
    parameter integer TAPS = 127
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   clear,
    input  wire        [TAPS-1:0] tap_sign,
    input  wire        [TAPS-1:0] tap_first,
    input  wire        [     7:0] pair_delay,
    input  wire                   short_word,
    input  wire                   in_valid,
    input  wire        [    31:0] in_data,
    output wire                   out_valid,
    output wire signed [    30:0] out_corr_re,
    output wire signed [    30:0] out_corr_im,
    output wire        [    31:0] out_energy,
    output wire                   busy
);

  localparam integer SAMPLE_W = 16;
  localparam integer PROD_W = 32;
  localparam integer SUM_W = 33;
  localparam integer DIFF_W = 25;
  localparam integer POWER_W = 24;
  localparam integer PAIR_W = 25;
  localparam integer CORR_W = 31;
  localparam integer ENERGY_W = 32;
  localparam integer ROUND_SHIFT = 8;
  localparam integer DELAY_DEPTH = 256;
  localparam integer DELAY_ADDR_W = 8;
  localparam [15:0] INDEX_MAX = 16'hffff;
  localparam signed [SUM_W-1:0] ROUND_HALF = 33'sd128;

  // sample index
  reg [15:0] index_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      index_reg <= 16'd0;
    end else if (in_valid && index_reg != INDEX_MAX) begin
      index_reg <= index_reg + 16'd1;
    end
  end

  // multiplier inputs, sample n and sample n-2
  reg                        valid1_reg;
  reg         [        15:0] index1_reg;
  reg signed  [SAMPLE_W-1:0] now_i_reg;
  reg signed  [SAMPLE_W-1:0] now_q_reg;
  reg signed  [SAMPLE_W-1:0] old_i_reg;
  reg signed  [  SAMPLE_W:0] now_sum_reg;
  reg signed  [  SAMPLE_W:0] old_sum_reg;
  reg signed  [  SAMPLE_W:0] old_diff_reg;
  reg         [        31:0] hist1_reg;
  reg         [        31:0] hist2_reg;

  wire signed [SAMPLE_W-1:0] in_i = in_data[15:0];
  wire signed [SAMPLE_W-1:0] in_q = in_data[31:16];
  wire signed [SAMPLE_W-1:0] hist_i = hist2_reg[15:0];
  wire signed [SAMPLE_W-1:0] hist_q = hist2_reg[31:16];

  always @(posedge clk) begin
    if (rst || clear) begin
      valid1_reg <= 1'b0;
      hist1_reg  <= 32'd0;
      hist2_reg  <= 32'd0;
    end else begin
      valid1_reg <= in_valid;
      if (in_valid) begin
        hist1_reg <= in_data;
        hist2_reg <= hist1_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      index1_reg <= index_reg;
      now_i_reg <= in_i;
      now_q_reg <= in_q;
      old_i_reg <= hist_i;
      now_sum_reg <= in_i + in_q;
      old_sum_reg <= hist_i + hist_q;
      old_diff_reg <= hist_i - hist_q;
    end
  end

  // products, with the differential product from three multipliers
  // old_i (now_i + now_q) - now_q (old_i - old_q) is the real part and
  // old_i (now_i + now_q) - now_i (old_i + old_q) the imaginary part.
  reg                     valid2_reg;
  reg        [      15:0] index2_reg;
  reg signed [ SUM_W-1:0] shared_reg;
  reg signed [ SUM_W-1:0] cross_re_reg;
  reg signed [ SUM_W-1:0] cross_im_reg;
  reg signed [PROD_W-1:0] i2_reg;
  reg signed [PROD_W-1:0] q2_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      index2_reg   <= index1_reg;
      shared_reg   <= old_i_reg * now_sum_reg;
      cross_re_reg <= now_q_reg * old_diff_reg;
      cross_im_reg <= now_i_reg * old_sum_reg;
      i2_reg       <= now_i_reg * now_i_reg;
      q2_reg       <= now_q_reg * now_q_reg;
    end
  end

  // differential product and power, rounded
  wire signed [SUM_W-1:0] diff_re_sum = shared_reg - cross_re_reg + ROUND_HALF;
  wire signed [SUM_W-1:0] diff_im_sum = shared_reg - cross_im_reg + ROUND_HALF;
  wire signed [SUM_W-1:0] power_sum = {i2_reg[PROD_W-1], i2_reg} + {q2_reg[PROD_W-1], q2_reg} +
      ROUND_HALF;
  // the shifts drop the sign extension, which the range analysis shows is redundant
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] diff_re_shift = diff_re_sum >>> ROUND_SHIFT;
  wire signed [SUM_W-1:0] diff_im_shift = diff_im_sum >>> ROUND_SHIFT;
  wire signed [SUM_W-1:0] power_shift = power_sum >>> ROUND_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  reg valid3_reg;
  reg [15:0] index3_reg;
  reg signed [DIFF_W-1:0] diff_re_reg;
  reg signed [DIFF_W-1:0] diff_im_reg;
  reg signed [DIFF_W-1:0] neg_re_reg;
  reg signed [DIFF_W-1:0] neg_im_reg;
  reg [POWER_W-1:0] power_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      index3_reg  <= index2_reg;
      diff_re_reg <= diff_re_shift[DIFF_W-1:0];
      diff_im_reg <= diff_im_shift[DIFF_W-1:0];
      neg_re_reg  <= -diff_re_shift[DIFF_W-1:0];
      neg_im_reg  <= -diff_im_shift[DIFF_W-1:0];
      power_reg   <= power_shift[POWER_W-1:0];
    end
  end

  // tap chains, one per component
  wire signed [CORR_W-1:0] corr_re;
  wire signed [CORR_W-1:0] corr_im;

  hhb_acq_corr_taps #(
      .TAPS(TAPS)
  ) u_taps_re (
      .clk        (clk),
      .in_valid   (valid3_reg),
      .tap_sign   (tap_sign),
      .tap_first  (tap_first),
      .in_term    (diff_re_reg),
      .in_term_neg(neg_re_reg),
      .out_corr   (corr_re)
  );

  hhb_acq_corr_taps #(
      .TAPS(TAPS)
  ) u_taps_im (
      .clk        (clk),
      .in_valid   (valid3_reg),
      .tap_sign   (tap_sign),
      .tap_first  (tap_first),
      .in_term    (diff_im_reg),
      .in_term_neg(neg_im_reg),
      .out_corr   (corr_im)
  );

  // pair power P(n) + P(n-2)
  reg               valid4_reg;
  reg [       15:0] index4_reg;
  reg [ PAIR_W-1:0] pair_reg;
  reg [POWER_W-1:0] power1_reg;
  reg [POWER_W-1:0] power2_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid4_reg <= 1'b0;
      power1_reg <= {POWER_W{1'b0}};
      power2_reg <= {POWER_W{1'b0}};
    end else begin
      valid4_reg <= valid3_reg;
      if (valid3_reg) begin
        power1_reg <= power_reg;
        power2_reg <= power1_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (valid3_reg) begin
      index4_reg <= index3_reg;
      pair_reg   <= {1'b0, power_reg} + {1'b0, power2_reg};
    end
  end

  // pair powers delayed by 2(L-1) samples
  // read one stage early and register the data, because the macro's
  // clock-to-output leaves no time for the energy adders. A delay of two or
  // more samples means the entry was written at least a clock before.
  wire [DELAY_ADDR_W-1:0] write_addr = index4_reg[DELAY_ADDR_W-1:0];
  wire [DELAY_ADDR_W-1:0] read_addr = index3_reg[DELAY_ADDR_W-1:0] - pair_delay;
  wire [      PAIR_W-1:0] pair_old;

  hhb_ram_2p #(
      .DEPTH (DELAY_DEPTH),
      .WIDTH (PAIR_W),
      .ADDR_W(DELAY_ADDR_W)
  ) u_delay (
      .clk    (clk),
      .wr_en  (valid4_reg),
      .wr_addr(write_addr),
      .wr_data(pair_reg),
      .wr_mask({PAIR_W{1'b1}}),
      .rd_en  (valid3_reg),
      .rd_addr(read_addr),
      .rd_data(pair_old)
  );

  reg                     valid5_reg;
  reg                     parity5_reg;
  reg        [PAIR_W-1:0] pair5_reg;
  reg                     old_used_reg;
  reg                     corr_used_reg;
  reg        [PAIR_W-1:0] pair_old_reg;
  reg signed [CORR_W-1:0] corr5_re_reg;
  reg signed [CORR_W-1:0] corr5_im_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid5_reg <= 1'b0;
    end else begin
      valid5_reg <= valid4_reg;
    end
  end

  always @(posedge clk) begin
    if (valid4_reg) begin
      parity5_reg  <= index4_reg[0];
      pair5_reg    <= pair_reg;
      old_used_reg <= (index4_reg >= {8'd0, pair_delay});
      corr_used_reg <= ({1'b0, index4_reg} + 17'd2 >= {9'd0, pair_delay}) && !short_word;
      pair_old_reg <= pair_old;
      corr5_re_reg <= corr_re;
      corr5_im_reg <= corr_im;
    end
  end

  // moving energy sum, one accumulator per sample parity
  reg [ENERGY_W-1:0] even_sum_reg;
  reg [ENERGY_W-1:0] odd_sum_reg;
  wire [ENERGY_W-1:0] parity_sum = parity5_reg ? odd_sum_reg : even_sum_reg;
  wire [PAIR_W-1:0] leaving = old_used_reg ? pair_old_reg : {PAIR_W{1'b0}};
  wire [ENERGY_W-1:0] energy_next = parity_sum + {{(ENERGY_W - PAIR_W) {1'b0}}, pair5_reg} -
      {{(ENERGY_W - PAIR_W) {1'b0}}, leaving};

  reg valid6_reg;
  reg signed [CORR_W-1:0] corr6_re_reg;
  reg signed [CORR_W-1:0] corr6_im_reg;
  reg [ENERGY_W-1:0] energy_reg;

  always @(posedge clk) begin
    if (rst || clear) begin
      valid6_reg   <= 1'b0;
      even_sum_reg <= {ENERGY_W{1'b0}};
      odd_sum_reg  <= {ENERGY_W{1'b0}};
    end else begin
      valid6_reg <= valid5_reg;
      if (valid5_reg && !parity5_reg) begin
        even_sum_reg <= energy_next;
      end
      if (valid5_reg && parity5_reg) begin
        odd_sum_reg <= energy_next;
      end
    end
  end

  always @(posedge clk) begin
    if (valid5_reg) begin
      corr6_re_reg <= corr_used_reg ? corr5_re_reg : {CORR_W{1'b0}};
      corr6_im_reg <= corr_used_reg ? corr5_im_reg : {CORR_W{1'b0}};
      energy_reg   <= short_word ? {ENERGY_W{1'b0}} : energy_next;
    end
  end

  assign out_valid = valid6_reg;
  assign out_corr_re = corr6_re_reg;
  assign out_corr_im = corr6_im_reg;
  assign out_energy = energy_reg;
  assign busy = valid1_reg || valid2_reg || valid3_reg || valid4_reg || valid5_reg || valid6_reg;

endmodule
