`include "hhb_defs.vh"

module hhb_tim_buf #(
    parameter integer ADDR_W = 10,
    parameter integer MARK_W = 29
) (
    input  wire              clk,
    input  wire              rst,
    input  wire              s_smp_tvalid,
    input  wire [      31:0] s_smp_tdata,
    input  wire [       2:0] s_smp_tkind,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [      31:0] rd_data,
    input  wire [  ADDR_W:0] free_count,
    output wire [  ADDR_W:0] write_count,
    output wire              write_ovf,
    output wire              m_mark_valid,
    input  wire              m_mark_ready,
    output wire [MARK_W-1:0] m_mark_data,
    output reg               ovf_sample
);

  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer MARK_DEPTH = 16;
  localparam integer MARK_LEVEL_W = 5;

  // marker entry: [28] end, [27:12] tag, [11:1] position, [0] overflow
  reg [COUNT_W-1:0] write_count_reg;
  reg in_burst_reg;
  reg ovf_reg;

  wire is_data = s_smp_tvalid && (s_smp_tkind == `HHB_KIND_DATA);
  wire is_start = s_smp_tvalid && (s_smp_tkind == `HHB_KIND_SOB);
  wire is_end = s_smp_tvalid && (s_smp_tkind == `HHB_KIND_EOB);
  wire [COUNT_W-1:0] held = write_count_reg - free_count;
  wire room = (held < DEPTH[COUNT_W-1:0]);
  wire write = is_data && in_burst_reg && room;
  wire drop = is_data && in_burst_reg && !room;

  // verilator lint_off UNUSEDSIGNAL
  // markers are never refused in operation, the checker watches the queue
  wire mark_in_ready;
  wire [MARK_LEVEL_W-1:0] mark_level;
  // verilator lint_on UNUSEDSIGNAL
  wire [MARK_W-1:0] mark_in = {is_end, s_smp_tdata[TAG_W-1:0], write_count_reg, ovf_reg};

  always @(posedge clk) begin
    if (rst) begin
      write_count_reg <= {COUNT_W{1'b0}};
      in_burst_reg <= 1'b0;
      ovf_reg <= 1'b0;
      ovf_sample <= 1'b0;
    end else begin
      ovf_sample <= drop;
      if (write) begin
        write_count_reg <= write_count_reg + 1'b1;
      end
      if (is_start) begin
        in_burst_reg <= 1'b1;
        ovf_reg <= 1'b0;
      end else if (is_end) begin
        in_burst_reg <= 1'b0;
        ovf_reg <= 1'b0;
      end else if (drop) begin
        ovf_reg <= 1'b1;
      end
    end
  end

  assign write_count = write_count_reg;
  assign write_ovf   = ovf_reg;

  hhb_ram_2p #(
      .DEPTH (DEPTH),
      .WIDTH (32),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_count_reg[ADDR_W-1:0]),
      .wr_data(s_smp_tdata),
      .wr_mask({32{1'b1}}),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  hhb_fifo #(
      .WIDTH  (MARK_W),
      .DEPTH  (MARK_DEPTH),
      .LEVEL_W(MARK_LEVEL_W)
  ) u_mark_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(is_start || is_end),
      .s_ready(mark_in_ready),
      .s_data (mark_in),
      .m_valid(m_mark_valid),
      .m_ready(m_mark_ready),
      .m_data (m_mark_data),
      .level  (mark_level)
  );

endmodule
