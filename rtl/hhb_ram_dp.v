module hhb_ram_dp #(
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
    output reg  [ WIDTH-1:0] a_rdata,
    input  wire              b_en,
    input  wire              b_we,
    input  wire [ADDR_W-1:0] b_addr,
    input  wire [ WIDTH-1:0] b_wdata,
    input  wire [ WIDTH-1:0] b_wmask,
    output reg  [ WIDTH-1:0] b_rdata
);

  // behavioral model, replaced by sg13g2_sram 2P macros in synthesis
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // the macro has no conflict handling, so the two ports must never write one
  // address in the same cycle, and a read of an address written in the same
  // cycle through the other port is undefined
  always @(posedge clk) begin
    if (a_en) begin
      if (a_we) begin
        mem[a_addr] <= (mem[a_addr] & ~a_wmask) | (a_wdata & a_wmask);
      end else begin
        a_rdata <= mem[a_addr];
      end
    end
    if (b_en) begin
      if (b_we) begin
        mem[b_addr] <= (mem[b_addr] & ~b_wmask) | (b_wdata & b_wmask);
      end else begin
        b_rdata <= mem[b_addr];
      end
    end
  end

endmodule
