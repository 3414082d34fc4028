`include "hhb_defs.vh"

module hhb_out_pack_hub (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       drop,
    input  wire                       enable,
    input  wire [                1:0] zsel,
    input  wire                       s_tvalid,
    output wire                       s_tready,
    input  wire [`HHB_DEC_BEAT_W-1:0] s_tdata,
    input  wire [    `HHB_KIND_W-1:0] s_tkind,
    output wire                       word_valid,
    input  wire                       word_ready,
    output wire [               31:0] word_data,
    output wire                       marker_valid,
    input  wire                       marker_ready,
    output wire                       marker_eob,
    output wire [               17:0] marker_data,
    output wire                       cw_done,
    output wire                       busy
);

  localparam integer BEAT_W = `HHB_DEC_BEAT_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer WORD_W = 32;

  reg beat_valid_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg [KIND_W-1:0] beat_kind_reg;
  reg [1:0] index_reg;

  wire is_data = (beat_kind_reg == `HHB_KIND_DATA);
  wire is_cwe = (beat_kind_reg == `HHB_KIND_CWE);
  wire is_marker = (beat_kind_reg == `HHB_KIND_SOB) || (beat_kind_reg == `HHB_KIND_EOB);

  // words per beat minus one: Z / 32 - 1
  wire [1:0] last_index = (zsel == `HHB_Z_32) ? 2'd0 : (zsel == `HHB_Z_64) ? 2'd1 : 2'd3;

  wire word_fire = word_valid && word_ready;
  wire data_done = word_fire && (index_reg == last_index);
  wire cwe_done = beat_valid_reg && is_cwe && enable;
  wire marker_done = marker_valid && marker_ready;
  wire other_done = beat_valid_reg && !is_data && !is_cwe && !is_marker;
  wire consume = data_done || cwe_done || marker_done || other_done;

  assign s_tready     = drop || !beat_valid_reg || consume;
  assign word_valid   = beat_valid_reg && is_data && enable && !drop;
  assign word_data    = beat_data_reg[index_reg*WORD_W+:WORD_W];
  assign marker_valid = beat_valid_reg && is_marker && !drop;
  assign marker_eob   = (beat_kind_reg == `HHB_KIND_EOB);
  assign marker_data  = beat_data_reg[17:0];
  assign cw_done      = cwe_done && !drop;
  assign busy         = beat_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      beat_data_reg  <= {BEAT_W{1'b0}};
      beat_kind_reg  <= `HHB_KIND_DATA;
      index_reg      <= 2'd0;
    end else if (drop) begin
      beat_valid_reg <= 1'b0;
      index_reg      <= 2'd0;
    end else begin
      if (word_fire) begin
        index_reg <= data_done ? 2'd0 : index_reg + 1'b1;
      end
      if (s_tready) begin
        beat_valid_reg <= s_tvalid;
        beat_data_reg  <= s_tdata;
        beat_kind_reg  <= s_tkind;
      end
    end
  end

endmodule
