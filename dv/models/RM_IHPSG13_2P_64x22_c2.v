module RM_IHPSG13_2P_64x22_c2 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [21:0] A_DIN,
    input  wire        A_DLY,
    output wire [21:0] A_DOUT,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [21:0] B_DIN,
    input  wire        B_DLY,
    output wire [21:0] B_DOUT
);

  // no bit mask and no BIST port on this shape
  hhb_sram_2p_model #(
      .DEPTH (64),
      .WIDTH (22),
      .ADDR_W(6)
  ) u_model (
      .a_clk(A_CLK),
      .a_men(A_MEN),
      .a_wen(A_WEN),
      .a_ren(A_REN),
      .a_addr(A_ADDR),
      .a_din(A_DIN),
      .a_dly(A_DLY),
      .a_bm({22{1'b1}}),
      .a_bist_en(1'b0),
      .a_dout(A_DOUT),
      .b_clk(B_CLK),
      .b_men(B_MEN),
      .b_wen(B_WEN),
      .b_ren(B_REN),
      .b_addr(B_ADDR),
      .b_din(B_DIN),
      .b_dly(B_DLY),
      .b_bm({22{1'b1}}),
      .b_bist_en(1'b0),
      .b_dout(B_DOUT)
  );

endmodule
