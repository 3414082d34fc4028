module hhb_ldpc_jobq #(
    parameter integer WIDTH  = 640,
    parameter integer ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             not_empty
);

  // jobs of the bursts in flight, too wide for flops at this depth
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer COUNT_W = ADDR_W + 1;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [COUNT_W-1:0] stored_reg;
  reg [COUNT_W-1:0] total_reg;
  reg pending_reg;
  reg head_valid_reg;

  wire push = s_valid && s_ready;
  wire pop = head_valid_reg && m_ready;
  wire issue = (stored_reg != {COUNT_W{1'b0}}) && !head_valid_reg && !pending_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg     <= {ADDR_W{1'b0}};
      rd_ptr_reg     <= {ADDR_W{1'b0}};
      stored_reg     <= {COUNT_W{1'b0}};
      total_reg      <= {COUNT_W{1'b0}};
      pending_reg    <= 1'b0;
      head_valid_reg <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (issue) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !issue) begin
        stored_reg <= stored_reg + 1'b1;
      end else if (issue && !push) begin
        stored_reg <= stored_reg - 1'b1;
      end
      if (push && !pop) begin
        total_reg <= total_reg + 1'b1;
      end else if (pop && !push) begin
        total_reg <= total_reg - 1'b1;
      end
      pending_reg <= issue;
      if (pending_reg) begin
        head_valid_reg <= 1'b1;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end
    end
  end

  hhb_ldpc_ram #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (issue),
      .rd_addr(rd_ptr_reg),
      .rd_data(m_data)
  );

  assign s_ready   = (total_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid   = head_valid_reg;
  assign not_empty = (total_reg != {COUNT_W{1'b0}});

endmodule
