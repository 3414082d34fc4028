module hhb_rsmp_post (
    input  wire        clk,
    input  wire        rst,
    input  wire        cfg_unit_ratio,
    input  wire [ 3:0] cfg_shift,
    input  wire [15:0] cfg_gain,
    input  wire [63:0] cfg_coef,
    input  wire [ 1:0] cfg_halfbands,
    input  wire        s_valid,
    input  wire        s_zero,
    input  wire [55:0] s_data,
    output wire        m_valid,
    output wire [31:0] m_data
);

  localparam integer ACC_W = 28;
  localparam integer RAW_W = 12;
  localparam integer SMP_W = 16;
  localparam integer COMBS = 4;
  localparam integer GAIN_W = 16;
  localparam integer PROD_W = SMP_W + GAIN_W - 1;
  localparam integer GAIN_SHIFT = 14;
  localparam signed [PROD_W-1:0] SAT_MAX = (1 <<< (SMP_W - 1)) - 1;
  localparam signed [PROD_W-1:0] SAT_MIN = -(1 <<< (SMP_W - 1));

  // input register
  reg        in_valid_reg;
  reg        in_zero_reg;
  reg [55:0] in_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_valid;
    end
    in_zero_reg <= s_zero;
    in_data_reg <= s_data;
  end

  // at R = 1 the item is a pair of raw samples for the first halfband
  wire pair_valid = in_valid_reg && cfg_unit_ratio;
  wire [31:0] pair_first = {in_data_reg[2*RAW_W-1:RAW_W], 4'd0, in_data_reg[RAW_W-1:0], 4'd0};
  wire [31:0] pair_second = {
    in_data_reg[4*RAW_W-1:3*RAW_W], 4'd0, in_data_reg[3*RAW_W-1:2*RAW_W], 4'd0
  };

  // combs, a zero item stands for a CIC output of zero after the burst
  reg comb_valid_reg[0:COMBS-1];
  reg comb_zero_reg[0:COMBS-1];
  reg [ACC_W-1:0] comb_out_reg[0:COMBS-1][0:1];
  reg [ACC_W-1:0] comb_delay_reg[0:COMBS-1][0:1];
  reg [ACC_W-1:0] comb_in[0:COMBS-1][0:1];
  reg comb_in_valid[0:COMBS-1];
  reg comb_in_zero[0:COMBS-1];
  integer stage;
  integer part;

  always @(*) begin
    comb_in_valid[0] = in_valid_reg && !cfg_unit_ratio;
    comb_in_zero[0]  = in_zero_reg;
    comb_in[0][0]    = in_data_reg[ACC_W-1:0];
    comb_in[0][1]    = in_data_reg[2*ACC_W-1:ACC_W];
    for (stage = 1; stage < COMBS; stage = stage + 1) begin
      comb_in_valid[stage] = comb_valid_reg[stage-1];
      comb_in_zero[stage]  = comb_zero_reg[stage-1];
      comb_in[stage][0]    = comb_out_reg[stage-1][0];
      comb_in[stage][1]    = comb_out_reg[stage-1][1];
    end
  end

  always @(posedge clk) begin
    for (stage = 0; stage < COMBS; stage = stage + 1) begin
      if (rst) begin
        comb_valid_reg[stage] <= 1'b0;
        comb_zero_reg[stage]  <= 1'b0;
        for (part = 0; part < 2; part = part + 1) begin
          comb_delay_reg[stage][part] <= {ACC_W{1'b0}};
        end
      end else begin
        comb_valid_reg[stage] <= comb_in_valid[stage];
        comb_zero_reg[stage]  <= comb_in_zero[stage];
        if (comb_in_valid[stage] && !comb_in_zero[stage]) begin
          for (part = 0; part < 2; part = part + 1) begin
            comb_delay_reg[stage][part] <= comb_in[stage][part];
          end
        end
      end
      for (part = 0; part < 2; part = part + 1) begin
        if (comb_in_zero[stage]) begin
          comb_out_reg[stage][part] <= {ACC_W{1'b0}};
        end else begin
          comb_out_reg[stage][part] <= comb_in[stage][part] - comb_delay_reg[stage][part];
        end
      end
    end
  end

  // output shift S - 4, floor
  reg                     shift_valid_reg;
  reg signed  [SMP_W-1:0] shift_out_reg                          [0:1];
  wire signed [ACC_W-1:0] comb_last_i = comb_out_reg[COMBS-1][0];
  wire signed [ACC_W-1:0] comb_last_q = comb_out_reg[COMBS-1][1];

  // the upper bits only repeat the sign, because |c| <= 2^11 R^4
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] shifted_i = comb_last_i >>> cfg_shift;
  wire signed [ACC_W-1:0] shifted_q = comb_last_q >>> cfg_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      shift_valid_reg <= 1'b0;
    end else begin
      shift_valid_reg <= comb_valid_reg[COMBS-1];
    end
    shift_out_reg[0] <= shifted_i[SMP_W-1:0];
    shift_out_reg[1] <= shifted_q[SMP_W-1:0];
  end

  // fine gain, G_R lies in 2^14..2^15 - 1 and so is a positive 16-bit coefficient
  reg                      gain_valid_reg;
  reg signed  [PROD_W-1:0] gain_prod_reg  [0:1];
  wire signed [PROD_W-1:0] gain_prod      [0:1];
  reg signed  [PROD_W-1:0] rounded        [0:1];
  reg signed  [ SMP_W-1:0] gain_out       [0:1];

  always @(posedge clk) begin
    if (rst) begin
      gain_valid_reg <= 1'b0;
    end else begin
      gain_valid_reg <= shift_valid_reg;
    end
  end

  genvar gain_part;
  generate
    for (gain_part = 0; gain_part < 2; gain_part = gain_part + 1) begin : g_gain
      hhb_rsmp_booth #(
          .DATA_W(SMP_W),
          .COEF_W(GAIN_W),
          .OUT_W (PROD_W)
      ) u_product (
          .data   (shift_out_reg[gain_part]),
          .coef   (cfg_gain),
          .product(gain_prod[gain_part])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (part = 0; part < 2; part = part + 1) begin
      gain_prod_reg[part] <= gain_prod[part];
    end
  end

  // rounding and saturation in the input clock of the fir
  always @(*) begin
    for (part = 0; part < 2; part = part + 1) begin
      rounded[part] = (gain_prod_reg[part] + (1 <<< (GAIN_SHIFT - 1))) >>> GAIN_SHIFT;
      if (rounded[part] > SAT_MAX) begin
        gain_out[part] = SAT_MAX[SMP_W-1:0];
      end else if (rounded[part] < SAT_MIN) begin
        gain_out[part] = SAT_MIN[SMP_W-1:0];
      end else begin
        gain_out[part] = rounded[part][SMP_W-1:0];
      end
    end
  end

  // droop FIR
  wire        fir_valid;
  wire [31:0] fir_data;

  hhb_rsmp_fir u_fir (
      .clk    (clk),
      .rst    (rst),
      .coef   (cfg_coef),
      .s_valid(gain_valid_reg),
      .s_data ({gain_out[1], gain_out[0]}),
      .m_valid(fir_valid),
      .m_data (fir_data)
  );

  // halfbands
  wire        hb1_valid;
  wire [31:0] hb1_data;
  wire        hb2_valid;
  wire [31:0] hb2_data;

  hhb_rsmp_hb u_hb1 (
      .clk     (clk),
      .rst     (rst),
      .s_valid (pair_valid || fir_valid),
      .s_pair  (cfg_unit_ratio),
      .s_first (cfg_unit_ratio ? pair_first : fir_data),
      .s_second(pair_second),
      .m_valid (hb1_valid),
      .m_data  (hb1_data)
  );

  hhb_rsmp_hb #(
      .SHARED(1)
  ) u_hb2 (
      .clk     (clk),
      .rst     (rst),
      .s_valid (hb1_valid),
      .s_pair  (1'b0),
      .s_first (hb1_data),
      .s_second(32'd0),
      .m_valid (hb2_valid),
      .m_data  (hb2_data)
  );

  assign m_valid = (cfg_halfbands == 2'd0) ? fir_valid :
                   (cfg_halfbands == 2'd1) ? hb1_valid : hb2_valid;
  assign m_data = (cfg_halfbands == 2'd0) ? fir_data : (cfg_halfbands == 2'd1) ? hb1_data : hb2_data;

endmodule
