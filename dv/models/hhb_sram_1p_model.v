module hhb_sram_1p_model #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 32,
    parameter integer ADDR_W = 8
) (
    input  wire              a_clk,
    input  wire              a_men,
    input  wire              a_wen,
    input  wire              a_ren,
    input  wire [ADDR_W-1:0] a_addr,
    input  wire [ WIDTH-1:0] a_din,
    input  wire              a_dly,
    input  wire [ WIDTH-1:0] a_bm,
    input  wire              a_bist_en,
    output wire [ WIDTH-1:0] a_dout
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] a_dout_reg;

  // a tie-off other than DLY high and BIST off leaves the output undefined
  wire a_ready = (a_dly === 1'b1) && (a_bist_en === 1'b0);
  wire [WIDTH-1:0] a_written = (mem[a_addr] & ~a_bm) | (a_din & a_bm);

  always @(posedge a_clk) begin
    if (!a_ready) begin
      a_dout_reg <= {WIDTH{1'bx}};
    end else if (a_men && a_wen) begin
      mem[a_addr] <= a_written;
      if (a_ren) begin
        a_dout_reg <= a_written;
      end
    end else if (a_men && a_ren) begin
      a_dout_reg <= mem[a_addr];
    end
  end

  assign a_dout = a_dout_reg;

endmodule
