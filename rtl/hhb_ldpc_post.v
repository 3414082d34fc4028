module hhb_ldpc_post #(
    parameter integer COLS  = 24,
    parameter integer COL_W = 5,
    parameter integer LANES = 32,
    parameter integer WIDTH = 8
) (
    input  wire                   clk,
    input  wire                   wr_en,
    input  wire [      COL_W-1:0] wr_col,
    input  wire [LANES*WIDTH-1:0] wr_data,
    input  wire                   rd_en,
    input  wire [      COL_W-1:0] rd_col,
    output wire [LANES*WIDTH-1:0] rd_data,
    input  wire [      COL_W-1:0] hd_col,
    output wire [      LANES-1:0] hd_data
);

  // two banks of half the lanes keep each flop array under 4,096 bits
  localparam integer HALF_W = LANES * WIDTH / 2;
  localparam integer HALF_LANES = LANES / 2;

  reg [HALF_W-1:0] low_mem[0:COLS-1];
  reg [HALF_W-1:0] high_mem[0:COLS-1];
  reg [LANES*WIDTH-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (wr_en) begin
      low_mem[wr_col]  <= wr_data[HALF_W-1:0];
      high_mem[wr_col] <= wr_data[LANES*WIDTH-1:HALF_W];
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= {high_mem[rd_col], low_mem[rd_col]};
    end
  end

  assign rd_data = rd_data_reg;

  // hard decisions for retirement
  wire [HALF_W-1:0] hd_low = low_mem[hd_col];
  wire [HALF_W-1:0] hd_high = high_mem[hd_col];

  genvar lane;
  generate
    for (lane = 0; lane < HALF_LANES; lane = lane + 1) begin : g_hd
      assign hd_data[lane] = hd_low[lane*WIDTH+WIDTH-1];
      assign hd_data[lane+HALF_LANES] = hd_high[lane*WIDTH+WIDTH-1];
    end
  endgenerate

endmodule
