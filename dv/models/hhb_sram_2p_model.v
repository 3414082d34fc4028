module hhb_sram_2p_model #(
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
    output wire [ WIDTH-1:0] a_dout,
    input  wire              b_clk,
    input  wire              b_men,
    input  wire              b_wen,
    input  wire              b_ren,
    input  wire [ADDR_W-1:0] b_addr,
    input  wire [ WIDTH-1:0] b_din,
    input  wire              b_dly,
    input  wire [ WIDTH-1:0] b_bm,
    input  wire              b_bist_en,
    output wire [ WIDTH-1:0] b_dout
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] a_dout_reg;
  reg [WIDTH-1:0] b_dout_reg;
  reg conflict_seen_reg;

  initial conflict_seen_reg = 1'b0;

  // a tie-off other than DLY high and BIST off leaves the outputs undefined
  wire a_ready = (a_dly === 1'b1) && (a_bist_en === 1'b0);
  wire b_ready = (b_dly === 1'b1) && (b_bist_en === 1'b0);
  wire a_write = a_men && a_wen;
  wire b_write = b_men && b_wen;
  wire same_addr = (a_addr == b_addr);

  // the macro has no conflict handling, so a word written through one port
  // reads undefined on the other in that cycle, and two writes leave it undefined
  wire [WIDTH-1:0] a_conflict = (b_write && same_addr) ? b_bm : {WIDTH{1'b0}};
  wire [WIDTH-1:0] b_conflict = (a_write && same_addr) ? a_bm : {WIDTH{1'b0}};
  wire [WIDTH-1:0] a_written = (mem[a_addr] & ~a_bm) | (a_din & a_bm);
  wire [WIDTH-1:0] b_written = (mem[b_addr] & ~b_bm) | (b_din & b_bm);

  always @(posedge a_clk) begin
    if (!a_ready) begin
      a_dout_reg <= {WIDTH{1'bx}};
    end else if (a_write) begin
      mem[a_addr] <= (a_written & ~a_conflict) | (a_conflict & {WIDTH{1'bx}});
      if (a_ren) begin
        a_dout_reg <= a_written;
      end
    end else if (a_men && a_ren) begin
      a_dout_reg <= (mem[a_addr] & ~a_conflict) | (a_conflict & {WIDTH{1'bx}});
    end
  end

  always @(posedge b_clk) begin
    if (!b_ready) begin
      b_dout_reg <= {WIDTH{1'bx}};
    end else if (b_write) begin
      mem[b_addr] <= (b_written & ~b_conflict) | (b_conflict & {WIDTH{1'bx}});
      if (b_ren) begin
        b_dout_reg <= b_written;
      end
    end else if (b_men && b_ren) begin
      b_dout_reg <= (mem[b_addr] & ~b_conflict) | (b_conflict & {WIDTH{1'bx}});
    end
  end

  // report the first conflict of every instance
  always @(posedge a_clk) begin
    if (!conflict_seen_reg && a_men && b_men && same_addr && (a_write || b_write)) begin
      conflict_seen_reg <= 1'b1;
      $display("%m: address %0d accessed on both ports while written", a_addr);
    end
  end

  assign a_dout = a_dout_reg;
  assign b_dout = b_dout_reg;

endmodule
