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

  // next column: the widest shape, or the narrowest one that covers the rest
  function integer column_width;
    input integer depth;
    input integer remaining;
    integer candidate;
    integer widest;
    integer fit;
    begin
      widest = 0;
      fit = 0;
      for (candidate = 64; candidate >= 8; candidate = candidate - 8) begin
        if (shape_area(depth, candidate) != 0) begin
          if (widest == 0) widest = candidate;
          if (candidate >= remaining) fit = candidate;
        end
      end
      column_width = (fit != 0) ? fit : widest;
    end
  endfunction

  function integer column_offset;
    input integer depth;
    input integer index;
    integer column;
    begin
      column_offset = 0;
      for (column = 0; column < index; column = column + 1) begin
        column_offset = column_offset + column_width(depth, WIDTH - column_offset);
      end
    end
  endfunction

  function integer column_count;
    input integer depth;
    integer covered;
    begin
      column_count = 0;
      covered = 0;
      while (covered < WIDTH) begin
        covered = covered + column_width(depth, WIDTH - covered);
        column_count = column_count + 1;
      end
    end
  endfunction

  function integer tiling_area;
    input integer depth;
    integer column;
    integer covered;
    integer width;
    begin
      tiling_area = 0;
      covered = 0;
      if (column_width(depth, WIDTH) != 0) begin
        for (column = 0; covered < WIDTH; column = column + 1) begin
          width = column_width(depth, WIDTH - covered);
          tiling_area = tiling_area + shape_area(depth, width);
          covered = covered + width;
        end
        tiling_area = tiling_area * ((DEPTH + depth - 1) / depth);
      end
    end
  endfunction

  function integer best_depth;
    input integer unused;
    integer depth;
    integer area;
    integer best_area;
    begin
      best_depth = 0;
      best_area  = 0;
      for (depth = 64; depth <= 4096; depth = depth * 2) begin
        area = tiling_area(depth);
        if (area != 0 && (best_area == 0 || area < best_area)) begin
          best_depth = depth;
          best_area  = area;
        end
      end
    end
  endfunction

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
