module hhb_ram_1p #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask,
    output wire [ WIDTH-1:0] rdata
);

  localparam integer FLOP_BITS = 4096;

  // 1P macro areas in square micrometres, from the PDK's liberty views
  function integer shape_area;
    input integer depth;
    input integer width;
    begin
      shape_area = 0;
      if (depth == 64 && width == 64) shape_area = 50489;
      if (depth == 256 && width == 8) shape_area = 17547;
      if (depth == 256 && width == 16) shape_area = 28127;
      if (depth == 256 && width == 32) shape_area = 49488;
      if (depth == 256 && width == 48) shape_area = 70850;
      if (depth == 256 && width == 64) shape_area = 93181;
      if (depth == 512 && width == 8) shape_area = 26138;
      if (depth == 512 && width == 16) shape_area = 45309;
      if (depth == 512 && width == 32) shape_area = 79720;
      if (depth == 512 && width == 64) shape_area = 150102;
      if (depth == 1024 && width == 8) shape_area = 49419;
      if (depth == 1024 && width == 16) shape_area = 79674;
      if (depth == 1024 && width == 32) shape_area = 140183;
      if (depth == 1024 && width == 64) shape_area = 263946;
      if (depth == 2048 && width == 64) shape_area = 491634;
      if (depth == 4096 && width == 8) shape_area = 146413;
      if (depth == 4096 && width == 16) shape_area = 257609;
    end
  endfunction

  localparam integer MIN_MACRO_DEPTH = 64;
  localparam integer MAX_MACRO_DEPTH = 4096;

  `include "hhb_ram_tiling.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      localparam integer MACRO_DEPTH = best_depth(0);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer COLUMNS = column_count(MACRO_DEPTH);
      localparam integer PADDED_W = column_offset(MACRO_DEPTH, COLUMNS);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer HIGH_W = ADDR_W - MACRO_ADDR_W;

      wire [ MACRO_ADDR_W-1:0] macro_addr;
      wire [     PADDED_W-1:0] padded_wdata;
      wire [     PADDED_W-1:0] padded_wmask;
      wire [         ROWS-1:0] row_en;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_W*ROWS-1:0] row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // data padding
      assign padded_wdata[WIDTH-1:0] = wdata;
      assign padded_wmask[WIDTH-1:0] = wmask;
      if (PADDED_W > WIDTH) begin : g_pad
        assign padded_wdata[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
        assign padded_wmask[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      // row select
      if (HIGH_W > 0) begin : g_rows
        wire [HIGH_W-1:0] high = addr[ADDR_W-1:MACRO_ADDR_W];
        reg  [HIGH_W-1:0] read_high_reg;
        genvar index;

        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        for (index = 0; index < ROWS; index = index + 1) begin : g_row_en
          assign row_en[index] = (high == index);
        end

        // the macros hold their output, so the select follows the row of the last read
        always @(posedge clk) begin
          if (en && !we) begin
            read_high_reg <= high;
          end
        end

        assign rdata = row_rdata[read_high_reg*PADDED_W+:WIDTH];
      end else begin : g_one_row
        if (HIGH_W < 0) begin : g_short_addr
          assign macro_addr = {{(-HIGH_W) {1'b0}}, addr};
        end else begin : g_full_addr
          assign macro_addr = addr;
        end
        assign row_en = 1'b1;
        assign rdata  = row_rdata[WIDTH-1:0];
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer OFFSET = column_offset(MACRO_DEPTH, column);
          localparam integer MACRO_W = column_width(MACRO_DEPTH, WIDTH - OFFSET);

          hhb_sram_1p #(
              .DEPTH (MACRO_DEPTH),
              .WIDTH (MACRO_W),
              .ADDR_W(MACRO_ADDR_W)
          ) u_sram (
              .clk    (clk),
              .a_en   (en && row_en[row]),
              .a_we   (we),
              .a_addr (macro_addr),
              .a_wdata(padded_wdata[OFFSET+:MACRO_W]),
              .a_wmask(padded_wmask[OFFSET+:MACRO_W]),
              .a_rdata(row_rdata[row*PADDED_W+OFFSET+:MACRO_W])
          );
        end
      end
    end
  endgenerate

endmodule
