`include "hhb_defs.vh"

module hhb_out_pack_soft (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      drop,
    input  wire                      enable,
    input  wire [               1:0] zsel,
    input  wire                      s_tvalid,
    output wire                      s_tready,
    input  wire [`HHB_CW_BEAT_W-1:0] s_tdata,
    input  wire [   `HHB_KIND_W-1:0] s_tkind,
    output wire                      word_valid,
    input  wire                      word_ready,
    output wire [              31:0] word_data,
    output wire                      marker_valid,
    input  wire                      marker_ready,
    output wire                      marker_eob,
    output wire [              17:0] marker_data,
    output wire                      cw_done,
    output wire                      busy
);

  localparam integer LLR_W = `HHB_LLR_W;
  localparam integer LANES = `HHB_LANES;
  localparam integer BEAT_W = `HHB_CW_BEAT_W;
  localparam integer PER_WORD = 5;
  localparam integer WORD_LLR_W = PER_WORD * LLR_W;
  // one beat on top of up to four LLRs left from the previous one
  localparam integer HOLD = LANES + PER_WORD - 1;
  localparam integer HOLD_W = HOLD * LLR_W;
  localparam integer AVAIL_W = 8;
  localparam integer BEATS_PER_CW = `HHB_BASE_COLS;
  localparam [AVAIL_W-1:0] FIVE = 8'd5;
  localparam [AVAIL_W-1:0] TEN = 8'd10;
  localparam integer LAST_BEAT_INDEX = BEATS_PER_CW - 1;
  localparam [4:0] LAST_BEAT = LAST_BEAT_INDEX[4:0];

  reg [HOLD_W-1:0] hold_reg;
  reg [AVAIL_W-1:0] avail_reg;
  // avail_reg at least 5 and at least 10, kept apart to shorten the ready path
  reg over_five_reg;
  reg over_ten_reg;
  reg pad_reg;
  reg [4:0] beat_count_reg;

  wire is_data = (s_tkind == `HHB_KIND_DATA);
  wire is_marker = (s_tkind == `HHB_KIND_SOB) || (s_tkind == `HHB_KIND_EOB);
  wire empty = (avail_reg == {AVAIL_W{1'b0}}) && !pad_reg;

  // LLRs per beat
  wire [AVAIL_W-1:0] lanes = (zsel == `HHB_Z_32) ? 8'd32 : (zsel == `HHB_Z_64) ? 8'd64 : 8'd128;

  // emit a full word, or the padded last word of a codeword
  wire full_word = over_five_reg;
  wire can_emit = enable && (full_word || (pad_reg && avail_reg != {AVAIL_W{1'b0}}));
  wire emit = can_emit && word_ready && !drop;
  wire [AVAIL_W-1:0] left = !emit ? avail_reg : full_word ? avail_reg - FIVE : {AVAIL_W{1'b0}};
  wire [HOLD_W-1:0] shifted = emit ? (hold_reg >> WORD_LLR_W) : hold_reg;

  wire room = emit ? !over_ten_reg : !over_five_reg;
  wire load = enable && !drop && s_tvalid && is_data && !pad_reg && room;
  wire [AVAIL_W-1:0] avail_next = load ? left + lanes : left;
  wire last_beat = (beat_count_reg == LAST_BEAT);

  // EOB with a partial codeword left: flush it first
  wire               flush = enable && !drop && s_tvalid && (s_tkind == `HHB_KIND_EOB) &&
      !pad_reg && (avail_reg != {AVAIL_W{1'b0}});

  // lanes above Z are cleared before the beat joins the buffer
  reg [BEAT_W-1:0] beat_masked;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      beat_masked[lane*LLR_W+:LLR_W] = (lane < lanes) ? s_tdata[lane*LLR_W+:LLR_W] : {LLR_W{1'b0}};
    end
  end

  reg [HOLD_W-1:0] placed;
  always @(*) begin
    case (left[2:0])
      3'd0: placed = {{(HOLD_W - BEAT_W) {1'b0}}, beat_masked};
      3'd1: placed = {{(HOLD_W - BEAT_W - LLR_W) {1'b0}}, beat_masked, {LLR_W{1'b0}}};
      3'd2: placed = {{(HOLD_W - BEAT_W - 2 * LLR_W) {1'b0}}, beat_masked, {(2 * LLR_W) {1'b0}}};
      3'd3: placed = {{(HOLD_W - BEAT_W - 3 * LLR_W) {1'b0}}, beat_masked, {(3 * LLR_W) {1'b0}}};
      default: placed = {beat_masked, {(4 * LLR_W) {1'b0}}};
    endcase
  end

  assign marker_valid = s_tvalid && is_marker && empty && !drop;
  assign marker_eob   = (s_tkind == `HHB_KIND_EOB);
  assign marker_data  = s_tdata[17:0];
  assign s_tready     = drop || load || (marker_valid && marker_ready) || (!is_data && !is_marker);
  assign word_valid   = can_emit && !drop;
  assign word_data    = {2'b00, hold_reg[WORD_LLR_W-1:0]};
  assign cw_done      = load && last_beat;
  assign busy         = !empty;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      hold_reg       <= {HOLD_W{1'b0}};
      avail_reg      <= {AVAIL_W{1'b0}};
      over_five_reg  <= 1'b0;
      over_ten_reg   <= 1'b0;
      pad_reg        <= 1'b0;
      beat_count_reg <= 5'd0;
    end else begin
      hold_reg      <= load ? (shifted | placed) : shifted;
      avail_reg     <= avail_next;
      over_five_reg <= (avail_next >= FIVE);
      over_ten_reg  <= (avail_next >= TEN);
      if (load) begin
        beat_count_reg <= last_beat ? 5'd0 : beat_count_reg + 1'b1;
      end
      if (load && last_beat) begin
        pad_reg <= 1'b1;
      end else if (flush) begin
        pad_reg <= 1'b1;
      end else if (pad_reg && left == {AVAIL_W{1'b0}}) begin
        pad_reg <= 1'b0;
      end
      if (marker_valid && marker_ready) begin
        beat_count_reg <= 5'd0;
      end
    end
  end

endmodule
