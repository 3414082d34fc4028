module hhb_ram_2p #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 32,
    parameter integer ADDR_W = 10,
    parameter integer FULL_WORD = 0
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam integer FLOP_BITS = 4096;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macro
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDTH-1:0] unused_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // port A writes and port B reads. A read of the address written in the
      // same cycle is undefined, as the macro has no conflict handling.
      hhb_ram_dp #(
          .DEPTH    (DEPTH),
          .WIDTH    (WIDTH),
          .ADDR_W   (ADDR_W),
          .FULL_WORD(FULL_WORD)
      ) u_ram (
          .clk    (clk),
          .a_en   (wr_en),
          .a_we   (1'b1),
          .a_addr (wr_addr),
          .a_wdata(wr_data),
          .a_wmask(wr_mask),
          .a_rdata(unused_rdata),
          .b_en   (rd_en),
          .b_we   (1'b0),
          .b_addr (rd_addr),
          .b_wdata({WIDTH{1'b0}}),
          .b_wmask({WIDTH{1'b0}}),
          .b_rdata(rd_data)
      );
    end
  endgenerate

endmodule
