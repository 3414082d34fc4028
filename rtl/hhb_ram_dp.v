module hhb_ram_dp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 32,
    parameter integer ADDR_W = 8,
    parameter integer FULL_WORD = 0
) (
    input  wire              clk,
    input  wire              a_en,
    input  wire              a_we,
    input  wire [ADDR_W-1:0] a_addr,
    input  wire [ WIDTH-1:0] a_wdata,
    input  wire [ WIDTH-1:0] a_wmask,
    output wire [ WIDTH-1:0] a_rdata,
    input  wire              b_en,
    input  wire              b_we,
    input  wire [ADDR_W-1:0] b_addr,
    input  wire [ WIDTH-1:0] b_wdata,
    input  wire [ WIDTH-1:0] b_wmask,
    output wire [ WIDTH-1:0] b_rdata
);

  localparam integer FLOP_BITS = 4096;

  // 2P macro areas in square micrometres, from the PDK's liberty views
  function integer shape_area;
    input integer depth;
    input integer width;
    begin
      shape_area = 0;
      // the 64-word shapes have no bit mask, so only instances that always write
      // whole words may set FULL_WORD
      if (FULL_WORD != 0 && depth == 64 && width == 22) shape_area = 39384;
      if (FULL_WORD != 0 && depth == 64 && width == 32) shape_area = 52621;
      if (depth == 256 && width == 8) shape_area = 38148;
      if (depth == 256 && width == 16) shape_area = 57521;
      if (depth == 256 && width == 32) shape_area = 96267;
      if (depth == 512 && width == 8) shape_area = 57397;
      if (depth == 512 && width == 16) shape_area = 88482;
      if (depth == 512 && width == 32) shape_area = 150650;
      if (depth == 1024 && width == 16) shape_area = 155154;
      if (depth == 1024 && width == 32) shape_area = 264167;
    end
  endfunction

  localparam integer MIN_MACRO_DEPTH = (FULL_WORD != 0) ? 64 : 256;
  localparam integer MAX_MACRO_DEPTH = 1024;

  `include "hhb_ram_tiling.vh"

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] a_rdata_reg;
      reg [WIDTH-1:0] b_rdata_reg;

      // two writes to one address in one cycle are undefined, as in the macro
      always @(posedge clk) begin
        if (a_en) begin
          if (a_we) begin
            mem[a_addr] <= (mem[a_addr] & ~a_wmask) | (a_wdata & a_wmask);
          end else begin
            a_rdata_reg <= mem[a_addr];
          end
        end
        if (b_en) begin
          if (b_we) begin
            mem[b_addr] <= (mem[b_addr] & ~b_wmask) | (b_wdata & b_wmask);
          end else begin
            b_rdata_reg <= mem[b_addr];
          end
        end
      end

      assign a_rdata = a_rdata_reg;
      assign b_rdata = b_rdata_reg;
    end else begin : g_macro
      localparam integer MACRO_DEPTH = best_depth(0);
      localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam integer COLUMNS = column_count(MACRO_DEPTH);
      localparam integer PADDED_W = column_offset(MACRO_DEPTH, COLUMNS);
      localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam integer HIGH_W = ADDR_W - MACRO_ADDR_W;

      wire [ MACRO_ADDR_W-1:0] a_macro_addr;
      wire [ MACRO_ADDR_W-1:0] b_macro_addr;
      wire [     PADDED_W-1:0] a_padded_wdata;
      wire [     PADDED_W-1:0] a_padded_wmask;
      wire [     PADDED_W-1:0] b_padded_wdata;
      wire [     PADDED_W-1:0] b_padded_wmask;
      wire [         ROWS-1:0] a_row_en;
      wire [         ROWS-1:0] b_row_en;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PADDED_W*ROWS-1:0] a_row_rdata;
      wire [PADDED_W*ROWS-1:0] b_row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // data padding
      assign a_padded_wdata[WIDTH-1:0] = a_wdata;
      assign a_padded_wmask[WIDTH-1:0] = a_wmask;
      assign b_padded_wdata[WIDTH-1:0] = b_wdata;
      assign b_padded_wmask[WIDTH-1:0] = b_wmask;
      if (PADDED_W > WIDTH) begin : g_pad
        assign a_padded_wdata[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
        assign a_padded_wmask[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
        assign b_padded_wdata[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
        assign b_padded_wmask[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      // row select
      if (HIGH_W > 0) begin : g_rows
        wire [HIGH_W-1:0] a_high = a_addr[ADDR_W-1:MACRO_ADDR_W];
        wire [HIGH_W-1:0] b_high = b_addr[ADDR_W-1:MACRO_ADDR_W];
        reg  [HIGH_W-1:0] a_read_high_reg;
        reg  [HIGH_W-1:0] b_read_high_reg;
        genvar index;

        assign a_macro_addr = a_addr[MACRO_ADDR_W-1:0];
        assign b_macro_addr = b_addr[MACRO_ADDR_W-1:0];
        for (index = 0; index < ROWS; index = index + 1) begin : g_row_en
          assign a_row_en[index] = (a_high == index);
          assign b_row_en[index] = (b_high == index);
        end

        // the macros hold their output, so the select follows the row of the last read
        always @(posedge clk) begin
          if (a_en && !a_we) begin
            a_read_high_reg <= a_high;
          end
          if (b_en && !b_we) begin
            b_read_high_reg <= b_high;
          end
        end

        assign a_rdata = a_row_rdata[a_read_high_reg*PADDED_W+:WIDTH];
        assign b_rdata = b_row_rdata[b_read_high_reg*PADDED_W+:WIDTH];
      end else begin : g_one_row
        if (HIGH_W < 0) begin : g_short_addr
          assign a_macro_addr = {{(-HIGH_W) {1'b0}}, a_addr};
          assign b_macro_addr = {{(-HIGH_W) {1'b0}}, b_addr};
        end else begin : g_full_addr
          assign a_macro_addr = a_addr;
          assign b_macro_addr = b_addr;
        end
        assign a_row_en = 1'b1;
        assign b_row_en = 1'b1;
        assign a_rdata  = a_row_rdata[WIDTH-1:0];
        assign b_rdata  = b_row_rdata[WIDTH-1:0];
      end

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam integer OFFSET = column_offset(MACRO_DEPTH, column);
          localparam integer MACRO_W = column_width(MACRO_DEPTH, WIDTH - OFFSET);

          hhb_sram_2p #(
              .DEPTH (MACRO_DEPTH),
              .WIDTH (MACRO_W),
              .ADDR_W(MACRO_ADDR_W)
          ) u_sram (
              .clk    (clk),
              .a_en   (a_en && a_row_en[row]),
              .a_we   (a_we),
              .a_addr (a_macro_addr),
              .a_wdata(a_padded_wdata[OFFSET+:MACRO_W]),
              .a_wmask(a_padded_wmask[OFFSET+:MACRO_W]),
              .a_rdata(a_row_rdata[row*PADDED_W+OFFSET+:MACRO_W]),
              .b_en   (b_en && b_row_en[row]),
              .b_we   (b_we),
              .b_addr (b_macro_addr),
              .b_wdata(b_padded_wdata[OFFSET+:MACRO_W]),
              .b_wmask(b_padded_wmask[OFFSET+:MACRO_W]),
              .b_rdata(b_row_rdata[row*PADDED_W+OFFSET+:MACRO_W])
          );
        end
      end
    end
  endgenerate

endmodule
