module hhb_rsmp_queue #(
    parameter integer WIDTH   = 60,
    parameter integer DEPTH   = 128,
    parameter integer ADDR_W  = 7,
    parameter integer LEVEL_W = 8
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [LEVEL_W-1:0] level
);

  localparam integer SLOTS = 2;
  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // words in the RAM that have not been read yet
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] stored_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg read_pending_reg;

  // two-entry output buffer, the RAM read takes one cycle
  reg [WIDTH-1:0] slot_reg[0:SLOTS-1];
  reg [1:0] slot_count_reg;
  reg slot_head_reg;
  reg slot_tail_reg;
  wire [WIDTH-1:0] ram_data;

  // a pop in this cycle frees its slot in time for a read issued now
  wire [1:0] slot_room = SLOTS[1:0] - slot_count_reg - {1'b0, read_pending_reg} + {1'b0, pop};
  wire read = (stored_reg != {LEVEL_W{1'b0}}) && (slot_room != 2'd0);

  hhb_ram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .wr_mask({WIDTH{1'b1}}),
      .rd_en  (read),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      stored_reg <= {LEVEL_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
      read_pending_reg <= 1'b0;
      slot_count_reg <= 2'd0;
      slot_head_reg <= 1'b0;
      slot_tail_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      stored_reg <= stored_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, read};
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
      read_pending_reg <= read;
      if (read_pending_reg) begin
        slot_tail_reg <= !slot_tail_reg;
      end
      if (pop) begin
        slot_head_reg <= !slot_head_reg;
      end
      slot_count_reg <= slot_count_reg + {1'b0, read_pending_reg} - {1'b0, pop};
    end
  end

  always @(posedge clk) begin
    if (read_pending_reg) begin
      slot_reg[slot_tail_reg] <= ram_data;
    end
  end

  assign s_ready = (level_reg != FULL);
  assign m_valid = (slot_count_reg != 2'd0);
  assign m_data  = slot_reg[slot_head_reg];
  assign level   = level_reg;

endmodule
