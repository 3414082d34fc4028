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
  localparam [COUNT_W-1:0] LAST_EXTRA = WIN_EXTRA[COUNT_W-1:0] - 1'b1;

  reg [COUNT_W-1:0] count_reg;
  reg parity_reg;
  reg [GROUPS*COUNT_W-1:0] last_reg;
  wire [GROUPS-1:0] group_done;

  assign win_start = (count_reg == {COUNT_W{1'b0}});
  assign rec_load  = (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});

  // each group's last cycle is kept apart, so the end needs no maximum. The degrees come
  // from group registers in count 1, where no window can end while WIN_EXTRA is 3 or more.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [COUNT_W-1:0] degree = {{(COUNT_W - EDGE_W) {1'b0}}, degree_max[group*EDGE_W+:EDGE_W]};

      always @(posedge clk) begin
        if (rst) begin
          last_reg[group*COUNT_W+:COUNT_W] <= LAST_EXTRA;
        end else if (rec_load) begin
          last_reg[group*COUNT_W+:COUNT_W] <= degree + LAST_EXTRA;
        end
      end

      assign group_done[group] = (count_reg >= last_reg[group*COUNT_W+:COUNT_W]);
    end
  endgenerate

  assign win_end = !win_start && (&group_done);

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {COUNT_W{1'b0}};
      parity_reg <= 1'b0;
    end else if (win_end) begin
      count_reg  <= {COUNT_W{1'b0}};
      parity_reg <= ~parity_reg;
    end else begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign count  = count_reg;
  assign parity = parity_reg;

endmodule
