module hhb_trk_front #(
    parameter integer INFO_W = 5
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_valid,
    input  wire [INFO_W-1:0] s_info,
    input  wire [      31:0] s_data,
    input  wire [      15:0] inv_amp,
    input  wire [      19:0] ring_threshold,
    output wire              m_valid,
    output wire [INFO_W-1:0] m_info,
    output wire [      15:0] m_yn_i,
    output wire [      15:0] m_yn_q,
    output wire [      15:0] m_angle,
    output wire              m_outer
);

  `include "gen/hhb_trk_tables.vh"

  localparam integer SAMPLE_W = 16;
  localparam integer PRODUCT_W = 33;
  localparam integer NORM_SHIFT = 12;
  localparam integer CORDIC_W = 20;
  localparam integer ANGLE_W = 18;
  localparam integer STEPS = 16;
  localparam [ANGLE_W-1:0] HALF_CYCLE = 18'h20000;
  localparam signed [PRODUCT_W-1:0] NORM_HALF = 33'sd2048;
  localparam signed [PRODUCT_W-1:0] SAMPLE_MAX = 33'sd32767;
  localparam signed [PRODUCT_W-1:0] SAMPLE_MIN = -33'sd32768;

  // amplitude normalization
  reg                         prod_valid_reg;
  reg         [   INFO_W-1:0] prod_info_reg;
  reg signed  [PRODUCT_W-1:0] prod_i_reg;
  reg signed  [PRODUCT_W-1:0] prod_q_reg;

  wire signed [ SAMPLE_W-1:0] in_i = s_data[15:0];
  wire signed [ SAMPLE_W-1:0] in_q = s_data[31:16];
  wire signed [   SAMPLE_W:0] inv_amp_signed = {1'b0, inv_amp};

  always @(posedge clk) begin
    prod_info_reg <= s_info;
    prod_i_reg    <= in_i * inv_amp_signed;
    prod_q_reg    <= in_q * inv_amp_signed;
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

  reg                norm_valid_reg;
  reg [  INFO_W-1:0] norm_info_reg;
  reg [SAMPLE_W-1:0] norm_i_reg;
  reg [SAMPLE_W-1:0] norm_q_reg;

  always @(posedge clk) begin
    norm_info_reg <= prod_info_reg;
    norm_i_reg    <= round_sat(prod_i_reg);
    norm_q_reg    <= round_sat(prod_q_reg);
    if (rst) begin
      norm_valid_reg <= 1'b0;
    end else begin
      norm_valid_reg <= prod_valid_reg;
    end
  end

  // cordic, stage 0 folds the left half-plane onto the right one
  reg valid_reg[0:STEPS];
  reg [INFO_W-1:0] info_reg[0:STEPS];
  reg [SAMPLE_W-1:0] yn_i_reg[0:STEPS];
  reg [SAMPLE_W-1:0] yn_q_reg[0:STEPS];
  reg signed [CORDIC_W-1:0] x_reg[0:STEPS];
  reg signed [CORDIC_W-1:0] y_reg[0:STEPS];
  reg [ANGLE_W-1:0] z_reg[0:STEPS];

  wire signed [CORDIC_W-1:0] norm_i_wide = {
    {(CORDIC_W - SAMPLE_W) {norm_i_reg[SAMPLE_W-1]}}, norm_i_reg
  };
  wire signed [CORDIC_W-1:0] norm_q_wide = {
    {(CORDIC_W - SAMPLE_W) {norm_q_reg[SAMPLE_W-1]}}, norm_q_reg
  };

  always @(posedge clk) begin
    info_reg[0] <= norm_info_reg;
    yn_i_reg[0] <= norm_i_reg;
    yn_q_reg[0] <= norm_q_reg;
    if (norm_i_reg[SAMPLE_W-1]) begin
      x_reg[0] <= -(norm_i_wide <<< 2);
      y_reg[0] <= -(norm_q_wide <<< 2);
      z_reg[0] <= HALF_CYCLE;
    end else begin
      x_reg[0] <= norm_i_wide <<< 2;
      y_reg[0] <= norm_q_wide <<< 2;
      z_reg[0] <= {ANGLE_W{1'b0}};
    end
    if (rst) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= norm_valid_reg;
    end
  end

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire signed [CORDIC_W-1:0] x_shift = x_reg[step] >>> step;
      wire signed [CORDIC_W-1:0] y_shift = y_reg[step] >>> step;
      wire [ANGLE_W-1:0] atan = trk_cordic_atan(step);

      always @(posedge clk) begin
        info_reg[step+1] <= info_reg[step];
        yn_i_reg[step+1] <= yn_i_reg[step];
        yn_q_reg[step+1] <= yn_q_reg[step];
        if (!y_reg[step][CORDIC_W-1]) begin
          x_reg[step+1] <= x_reg[step] + y_shift;
          y_reg[step+1] <= y_reg[step] - x_shift;
          z_reg[step+1] <= z_reg[step] + atan;
        end else begin
          x_reg[step+1] <= x_reg[step] - y_shift;
          y_reg[step+1] <= y_reg[step] + x_shift;
          z_reg[step+1] <= z_reg[step] - atan;
        end
        if (rst) begin
          valid_reg[step+1] <= 1'b0;
        end else begin
          valid_reg[step+1] <= valid_reg[step];
        end
      end
    end
  endgenerate

  // angle rounding and ring decision
  reg                 out_valid_reg;
  reg  [  INFO_W-1:0] out_info_reg;
  reg  [SAMPLE_W-1:0] out_yn_i_reg;
  reg  [SAMPLE_W-1:0] out_yn_q_reg;
  reg  [SAMPLE_W-1:0] out_angle_reg;
  reg                 out_outer_reg;

  // two guard bits fall away after rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ ANGLE_W-1:0] angle_rounded = z_reg[STEPS] + 18'd2;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    out_info_reg  <= info_reg[STEPS];
    out_yn_i_reg  <= yn_i_reg[STEPS];
    out_yn_q_reg  <= yn_q_reg[STEPS];
    out_angle_reg <= angle_rounded[ANGLE_W-1:2];
    out_outer_reg <= (x_reg[STEPS] >= $signed(ring_threshold));
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_reg[STEPS];
    end
  end

  assign m_valid = out_valid_reg;
  assign m_info  = out_info_reg;
  assign m_yn_i  = out_yn_i_reg;
  assign m_yn_q  = out_yn_q_reg;
  assign m_angle = out_angle_reg;
  assign m_outer = out_outer_reg;

endmodule
