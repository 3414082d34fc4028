`include "hhb_defs.vh"

module hhb_dil_drain (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        ev_valid,
    input  wire [                41:0] ev_data,
    output wire                        ev_pop,
    output wire                        job_offer,
    input  wire                        job_taken,
    output wire                        rd_en,
    output wire [                 5:0] rd_row,
    input  wire [4*`HHB_CW_BEAT_W-1:0] rd_data,
    output wire                        free_valid,
    output wire                        free_buf,
    output wire                        m_cw_tvalid,
    input  wire                        m_cw_tready,
    output wire [  `HHB_CW_BEAT_W-1:0] m_cw_tdata,
    output wire [     `HHB_KIND_W-1:0] m_cw_tkind,
    output wire                        busy
);

  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer BEAT_W = `HHB_CW_BEAT_W;
  localparam integer LLR_W = `HHB_LLR_W;
  localparam integer LANES = `HHB_LANES;
  localparam [4:0] LAST_BEAT = `HHB_BASE_COLS - 1;
  localparam integer IDX_W = 13;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_LEVEL_W = 3;
  localparam integer ENTRY_W = KIND_W + BEAT_W;

  // event fields
  localparam [1:0] EV_SOB = 2'd0;
  localparam [1:0] EV_CW = 2'd1;
  localparam [1:0] EV_EOB = 2'd2;

  wire [      1:0] ev_type = ev_data[41:40];
  wire [     15:0] ev_tag = ev_data[39:24];
  wire             ev_buf = ev_data[23];
  wire [      2:0] ev_mod = ev_data[22:20];
  wire [      1:0] ev_zsel = ev_data[19:18];
  wire [IDX_W-1:0] ev_rows = {1'b0, ev_data[17:6]};
  wire [      5:0] ev_long = ev_data[5:0];

  // drain states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_JOB = 2'd1;
  localparam [1:0] ST_SOB = 2'd2;
  localparam [1:0] ST_CW = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] inflight_reg;
  wire [OUT_LEVEL_W-1:0] out_level;
  wire credit = ({1'b0, inflight_reg} + out_level) < OUT_DEPTH[OUT_LEVEL_W-1:0];

  // column walk over the codeword, col is the column of bit b Z
  reg [4:0] beat_reg;
  reg [5:0] col_reg;
  reg [1:0] col_mod_reg;
  reg [IDX_W-1:0] next1_reg;
  reg [IDX_W-1:0] next2_reg;
  reg [IDX_W-1:0] window_reg;

  wire [IDX_W-1:0] lanes_z = {{(IDX_W - 8) {1'b0}}, 8'd32} << ev_zsel;
  wire [IDX_W-1:0] window_next = window_reg + lanes_z;
  wire [5:0] col_plus2 = col_reg + 6'd2;
  wire [IDX_W-1:0] next3 = next2_reg + ev_rows + {{(IDX_W - 1) {1'b0}}, (col_plus2 < ev_long)};
  wire cross2 = (next2_reg <= window_next);
  wire cross1 = (next1_reg <= window_next);
  wire [1:0] mod_m1 = ev_mod[1:0] - 2'd1;
  wire [1:0] col_mod_inc1 = (col_mod_reg == mod_m1) ? 2'd0 : col_mod_reg + 2'd1;
  wire [1:0] col_mod_inc2 = (col_mod_inc1 == mod_m1) ? 2'd0 : col_mod_inc1 + 2'd1;
  wire [IDX_W-1:0] start1 = ev_rows + {{(IDX_W - 1) {1'b0}}, (ev_long != 6'd0)};
  wire [IDX_W-1:0] start2 = start1 + ev_rows + {{(IDX_W - 1) {1'b0}}, (ev_long > 6'd1)};

  wire issue_beat = (state_reg == ST_CW) && credit;
  wire last_beat = (beat_reg == LAST_BEAT);
  wire issue_sob = (state_reg == ST_SOB) && credit;
  wire issue_eob = (state_reg == ST_IDLE) && ev_valid && (ev_type == EV_EOB) && credit;

  assign ev_pop = issue_sob || issue_eob || (issue_beat && last_beat);
  assign job_offer = (state_reg == ST_JOB);
  assign rd_en = issue_beat;
  assign rd_row = {1'b0, beat_reg} + (ev_buf ? 6'd24 : 6'd0);
  assign free_valid = issue_beat && last_beat;
  assign free_buf = ev_buf;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (ev_valid && ev_type == EV_SOB) begin
            state_reg <= ST_JOB;
          end else if (ev_valid && ev_type == EV_CW) begin
            state_reg <= ST_CW;
          end
        end
        ST_JOB: begin
          if (job_taken) begin
            state_reg <= ST_SOB;
          end
        end
        ST_SOB: begin
          if (credit) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          if (issue_beat && last_beat) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      beat_reg <= 5'd0;
      col_reg <= 6'd0;
      col_mod_reg <= 2'd0;
      window_reg <= {IDX_W{1'b0}};
      next1_reg <= start1;
      next2_reg <= start2;
    end else if (issue_beat) begin
      beat_reg   <= beat_reg + 5'd1;
      window_reg <= window_next;
      if (cross2) begin
        col_reg <= col_plus2;
        col_mod_reg <= col_mod_inc2;
        next1_reg <= next3;
        next2_reg <= next3 + ev_rows + {{(IDX_W - 1) {1'b0}}, ((col_reg + 6'd3) < ev_long)};
      end else if (cross1) begin
        col_reg <= col_reg + 6'd1;
        col_mod_reg <= col_mod_inc1;
        next1_reg <= next2_reg;
        next2_reg <= next3;
      end
    end
  end

  // read pipeline, stage one holds the lane selection of the beat being read
  reg                p1_valid_reg;
  reg  [ KIND_W-1:0] p1_kind_reg;
  reg  [       15:0] p1_tag_reg;
  reg  [        7:0] p1_edge1_reg;
  reg  [        7:0] p1_edge2_reg;
  reg  [        1:0] p1_col_mod_reg;
  reg  [        2:0] p1_mod_reg;
  reg  [        7:0] p1_lanes_reg;
  reg                p2_valid_reg;
  reg  [ENTRY_W-1:0] p2_entry_reg;

  // a boundary at or beyond the window end selects no lane
  wire [  IDX_W-1:0] edge1 = next1_reg - window_reg;
  wire [  IDX_W-1:0] edge2 = next2_reg - window_reg;

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      inflight_reg <= 2'd0;
    end else begin
      p1_valid_reg <= issue_beat || issue_sob || issue_eob;
      p2_valid_reg <= p1_valid_reg;
      inflight_reg <= inflight_reg + {1'b0, (issue_beat || issue_sob || issue_eob)} -
          {1'b0, p2_valid_reg};
    end
    p1_kind_reg <= issue_beat ? `HHB_KIND_DATA : issue_sob ? `HHB_KIND_SOB : `HHB_KIND_EOB;
    p1_tag_reg <= ev_tag;
    p1_edge1_reg <= (edge1 > 13'd128) ? 8'd128 : edge1[7:0];
    p1_edge2_reg <= (edge2 > 13'd128) ? 8'd128 : edge2[7:0];
    p1_col_mod_reg <= col_mod_reg;
    p1_mod_reg <= ev_mod;
    p1_lanes_reg <= lanes_z[7:0];
  end

  // lane selection from the bank that owns each bit
  reg     [BEAT_W-1:0] beat;
  reg     [       2:0] owner;
  integer              lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      owner = {1'b0, p1_col_mod_reg} + {2'b00, (lane[7:0] >= p1_edge1_reg)} +
          {2'b00, (lane[7:0] >= p1_edge2_reg)};
      if (owner >= p1_mod_reg) begin
        owner = owner - p1_mod_reg;
      end
      if (lane[7:0] >= p1_lanes_reg) begin
        beat[lane*LLR_W+:LLR_W] = {LLR_W{1'b0}};
      end else begin
        case (owner[1:0])
          2'd0: beat[lane*LLR_W+:LLR_W] = rd_data[0*BEAT_W+lane*LLR_W+:LLR_W];
          2'd1: beat[lane*LLR_W+:LLR_W] = rd_data[1*BEAT_W+lane*LLR_W+:LLR_W];
          2'd2: beat[lane*LLR_W+:LLR_W] = rd_data[2*BEAT_W+lane*LLR_W+:LLR_W];
          default: beat[lane*LLR_W+:LLR_W] = rd_data[3*BEAT_W+lane*LLR_W+:LLR_W];
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (p1_kind_reg == `HHB_KIND_DATA) begin
      p2_entry_reg <= {p1_kind_reg, beat};
    end else begin
      p2_entry_reg <= {p1_kind_reg, {(BEAT_W - 16) {1'b0}}, p1_tag_reg};
    end
  end

  wire               out_valid;
  wire [ENTRY_W-1:0] out_entry;
  // never full because reads are issued against credit
  /* verilator lint_off UNUSEDSIGNAL */
  wire               out_room;
  /* verilator lint_on UNUSEDSIGNAL */

  hhb_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (OUT_DEPTH),
      .LEVEL_W(OUT_LEVEL_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(p2_valid_reg),
      .s_ready(out_room),
      .s_data (p2_entry_reg),
      .m_valid(out_valid),
      .m_ready(m_cw_tready),
      .m_data (out_entry),
      .level  (out_level)
  );

  assign m_cw_tvalid = out_valid && !rst;
  assign m_cw_tkind = out_entry[ENTRY_W-1-:KIND_W];
  assign m_cw_tdata = out_entry[BEAT_W-1:0];
  assign busy = (state_reg != ST_IDLE) || (inflight_reg != 2'd0) || out_valid;

endmodule
