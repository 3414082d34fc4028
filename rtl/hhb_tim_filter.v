module hhb_tim_filter #(
    parameter integer SIDE_W   = 24,
    parameter integer KIND_LSB = 21
) (
    input  wire              clk,
    input  wire              rst,
    input  wire [     255:0] s_tok_window,
    input  wire [      15:0] s_tok_mu,
    input  wire              s_tok_valid,
    input  wire [SIDE_W-1:0] s_tok_side,
    output wire              interp_valid,
    output wire              m_valid,
    output wire [      31:0] m_data,
    output wire [SIDE_W-1:0] m_side
);

  wire [31:0] interp_data;
  wire [SIDE_W-1:0] interp_side;

  hhb_tim_farrow #(
      .SIDE_W(SIDE_W)
  ) u_farrow (
      .clk     (clk),
      .rst     (rst),
      .s_window(s_tok_window),
      .s_mu    (s_tok_mu),
      .s_valid (s_tok_valid),
      .s_side  (s_tok_side),
      .m_valid (interp_valid),
      .m_data  (interp_data),
      .m_side  (interp_side)
  );

  hhb_tim_mf #(
      .SIDE_W  (SIDE_W),
      .KIND_LSB(KIND_LSB)
  ) u_mf (
      .clk    (clk),
      .rst    (rst),
      .s_valid(interp_valid),
      .s_data (interp_data),
      .s_side (interp_side),
      .m_valid(m_valid),
      .m_data (m_data),
      .m_side (m_side)
  );

endmodule
