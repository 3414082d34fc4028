module hhb_acq_sym_fifo #(
    parameter integer WIDTH  = 33,
    parameter integer DEPTH  = 512,
    parameter integer ADDR_W = 9
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             empty
);

  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer AHEAD_DEPTH = 2;
  localparam integer AHEAD_LEVEL_W = 2;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];
  localparam [AHEAD_LEVEL_W:0] AHEAD_LIMIT = AHEAD_DEPTH[AHEAD_LEVEL_W:0];

  reg [ADDR_W-1:0] write_ptr_reg;
  reg [ADDR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] stored_reg;
  reg inflight_reg;

  wire [AHEAD_LEVEL_W-1:0] ahead_level;
  // the read-ahead count guarantees room, the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire ahead_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDTH-1:0] ram_data;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // read ahead while the output queue has a free place after this cycle
  wire [AHEAD_LEVEL_W:0] ahead_taken = {1'b0, ahead_level} + {{AHEAD_LEVEL_W{1'b0}}, inflight_reg} -
      {{AHEAD_LEVEL_W{1'b0}}, pop};
  wire fetch = (stored_reg != {COUNT_W{1'b0}}) && (ahead_taken < AHEAD_LIMIT);

  assign s_ready = (stored_reg != FULL_COUNT);

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {ADDR_W{1'b0}};
      read_ptr_reg  <= {ADDR_W{1'b0}};
      stored_reg    <= {COUNT_W{1'b0}};
      inflight_reg  <= 1'b0;
    end else begin
      inflight_reg <= fetch;
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (fetch) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (push && !fetch) begin
        stored_reg <= stored_reg + 1'b1;
      end else if (fetch && !push) begin
        stored_reg <= stored_reg - 1'b1;
      end
    end
  end

  hhb_ram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_ptr_reg),
      .wr_data(s_data),
      .wr_mask({WIDTH{1'b1}}),
      .rd_en  (fetch),
      .rd_addr(read_ptr_reg),
      .rd_data(ram_data)
  );

  hhb_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (AHEAD_DEPTH),
      .LEVEL_W(AHEAD_LEVEL_W)
  ) u_ahead (
      .clk    (clk),
      .rst    (rst),
      .s_valid(inflight_reg),
      .s_ready(ahead_ready),
      .s_data (ram_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (ahead_level)
  );

  assign empty = (stored_reg == {COUNT_W{1'b0}}) && !inflight_reg && !m_valid;

endmodule
