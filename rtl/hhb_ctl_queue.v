module hhb_ctl_queue #(
    parameter integer DEPTH   = 16,
    parameter integer PTR_W   = 4,
    parameter integer LEVEL_W = 5,
    parameter integer START_W = 48,
    parameter integer BODY_W  = 128,
    parameter integer UW_W    = 128
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               flush,
    input  wire               push,
    input  wire [START_W-1:0] push_start,
    input  wire [ BODY_W-1:0] push_body,
    input  wire [   UW_W-1:0] push_uw,
    input  wire               pop,
    output wire [LEVEL_W-1:0] level,
    output wire [START_W-1:0] head_start,
    output wire [START_W-1:0] next_start,
    output wire [ BODY_W-1:0] head_body,
    output wire [   UW_W-1:0] head_uw
);

  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_TWO = 2;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH_WORD[LEVEL_W-1:0];

  // three arrays, each under 4,096 bits
  reg [START_W-1:0] start_mem[0:DEPTH-1];
  reg [ BODY_W-1:0] body_mem [0:DEPTH-1];
  reg [   UW_W-1:0] uw_mem   [0:DEPTH-1];

  reg [  PTR_W-1:0] wr_ptr_reg;
  reg [  PTR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [START_W-1:0] head_start_reg;
  reg [START_W-1:0] next_start_reg;

  wire [PTR_W-1:0] third_ptr = rd_ptr_reg + {{(PTR_W - 2) {1'b0}}, 2'd2};
  wire pop_ok = pop && !flush && (level_reg != {LEVEL_W{1'b0}});
  wire push_ok = push && !flush && ((level_reg != LEVEL_FULL) || pop_ok);

  assign level      = level_reg;
  assign head_start = head_start_reg;
  assign next_start = next_start_reg;
  assign head_body  = body_mem[rd_ptr_reg];
  assign head_uw    = uw_mem[rd_ptr_reg];

  always @(posedge clk) begin
    if (push_ok) begin
      start_mem[wr_ptr_reg] <= push_start;
      body_mem[wr_ptr_reg]  <= push_body;
      uw_mem[wr_ptr_reg]    <= push_uw;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (push_ok) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop_ok) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push_ok && !pop_ok) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop_ok && !push_ok) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  // head and next start times kept in registers for the compare path
  always @(posedge clk) begin
    if (!rst_n) begin
      head_start_reg <= {START_W{1'b0}};
      next_start_reg <= {START_W{1'b0}};
    end else if (pop_ok) begin
      if (push_ok && level_reg == LEVEL_ONE) begin
        head_start_reg <= push_start;
      end else begin
        head_start_reg <= next_start_reg;
      end
      if (push_ok && level_reg == LEVEL_TWO) begin
        next_start_reg <= push_start;
      end else begin
        next_start_reg <= start_mem[third_ptr];
      end
    end else if (push_ok) begin
      if (level_reg == {LEVEL_W{1'b0}}) begin
        head_start_reg <= push_start;
      end
      if (level_reg == LEVEL_ONE) begin
        next_start_reg <= push_start;
      end
    end
  end

endmodule
