module hhb_sram_1p #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              a_en,
    input  wire              a_we,
    input  wire [ADDR_W-1:0] a_addr,
    input  wire [ WIDTH-1:0] a_wdata,
    input  wire [ WIDTH-1:0] a_wmask,
    output wire [ WIDTH-1:0] a_rdata
);

  // the read enable is held low during a write, so the output keeps the last word read
  generate
    if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 256 && WIDTH == 8) begin : g_256x8
      RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 256 && WIDTH == 48) begin : g_256x48
      RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
      RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
      RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 512 && WIDTH == 32) begin : g_512x32
      RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
      RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1024x32
      RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
      RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 4096 && WIDTH == 8) begin : g_4096x8
      RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
      RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
          .A_CLK(clk),
          .A_MEN(a_en),
          .A_WEN(a_en && a_we),
          .A_REN(a_en && !a_we),
          .A_ADDR(a_addr),
          .A_DIN(a_wdata),
          .A_DLY(1'b1),
          .A_DOUT(a_rdata),
          .A_BM(a_wmask),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR({ADDR_W{1'b0}}),
          .A_BIST_DIN({WIDTH{1'b0}}),
          .A_BIST_BM({WIDTH{1'b0}})
      );
    end else begin : g_no_shape
      // an unknown shape stops elaboration
      hhb_sram_no_such_shape u_missing ();
    end
  endgenerate

endmodule
