module hhb_ldpc_win #(
    parameter integer GROUPS = 4,
    parameter integer EDGE_W = 5,
    parameter integer COUNT_W = 6,
    parameter integer WIN_EXTRA = 7
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [GROUPS*EDGE_W-1:0] degree_max,
    output wire [      COUNT_W-1:0] count,
    output wire                     parity,
    output wire                     win_start,
    output wire                     win_end,
    output wire                     rec_load
);

  // a window covers the pipeline of its longest layer, so it ends drained
  localparam [COUNT_W-1:0] EXTRA = WIN_EXTRA[COUNT_W-1:0];

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] length_reg;
  reg parity_reg;
  reg [EDGE_W-1:0] degree_all;

  assign win_start = (count_reg == {COUNT_W{1'b0}});
  assign win_end   = !win_start && (count_reg == length_reg - 1'b1);
  assign rec_load  = (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});

  integer group_index;
  always @(*) begin
    degree_all = {EDGE_W{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      if (degree_max[group_index*EDGE_W+:EDGE_W] > degree_all) begin
        degree_all = degree_max[group_index*EDGE_W+:EDGE_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {COUNT_W{1'b0}};
      length_reg <= EXTRA;
      parity_reg <= 1'b0;
    end else begin
      if (win_start) begin
        length_reg <= {1'b0, degree_all} + EXTRA;
      end
      if (win_end) begin
        count_reg  <= {COUNT_W{1'b0}};
        parity_reg <= ~parity_reg;
      end else begin
        count_reg <= count_reg + 1'b1;
      end
    end
  end

  assign count  = count_reg;
  assign parity = parity_reg;

endmodule
