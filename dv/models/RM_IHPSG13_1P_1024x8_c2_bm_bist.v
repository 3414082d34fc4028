module RM_IHPSG13_1P_1024x8_c2_bm_bist (
    input  wire       A_CLK,
    input  wire       A_MEN,
    input  wire       A_WEN,
    input  wire       A_REN,
    input  wire [9:0] A_ADDR,
    input  wire [7:0] A_DIN,
    input  wire       A_DLY,
    output wire [7:0] A_DOUT,
    input  wire [7:0] A_BM,
    input  wire       A_BIST_CLK,
    input  wire       A_BIST_EN,
    input  wire       A_BIST_MEN,
    input  wire       A_BIST_WEN,
    input  wire       A_BIST_REN,
    input  wire [9:0] A_BIST_ADDR,
    input  wire [7:0] A_BIST_DIN,
    input  wire [7:0] A_BIST_BM
);

  // the BIST port is not modelled, only its enable
  /* verilator lint_off UNUSEDSIGNAL */
  wire [29:0] unused_a_bist = {
    A_BIST_CLK, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM
  };
  /* verilator lint_on UNUSEDSIGNAL */

  hhb_sram_1p_model #(
      .DEPTH (1024),
      .WIDTH (8),
      .ADDR_W(10)
  ) u_model (
      .a_clk(A_CLK),
      .a_men(A_MEN),
      .a_wen(A_WEN),
      .a_ren(A_REN),
      .a_addr(A_ADDR),
      .a_din(A_DIN),
      .a_dly(A_DLY),
      .a_bm(A_BM),
      .a_bist_en(A_BIST_EN),
      .a_dout(A_DOUT)
  );

endmodule
