`include "hhb_defs.vh"

module hhb_tim_seq #(
    parameter integer ADDR_W = 10,
    parameter integer MARK_W = 29,
    parameter integer SIDE_W = 24,
    parameter integer OUT_LEVEL_W = 7,
    parameter integer OUT_DEPTH = 64
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       valid_rst,
    input  wire                       s_mark_valid,
    output wire                       s_mark_ready,
    input  wire [         MARK_W-1:0] s_mark_data,
    input  wire [           ADDR_W:0] write_count,
    input  wire                       write_ovf,
    output wire [           ADDR_W:0] free_count,
    output wire                       rd_en,
    output wire [         ADDR_W-1:0] rd_addr,
    input  wire [               31:0] rd_data,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    input  wire [`HHB_RSMP_JOB_W-1:0] s_job_data,
    output wire                       m_job_valid,
    input  wire                       m_job_ready,
    output wire [ `HHB_TIM_JOB_W-1:0] m_job_data,
    input  wire                       s_uw_valid,
    output wire                       s_uw_ready,
    input  wire                       s_uw_found,
    input  wire [               15:0] s_uw_pos,
    input  wire [               15:0] s_uw_frac,
    input  wire                       s_step_valid,
    output wire                       s_step_ready,
    input  wire [               25:0] s_step_data,
    input  wire [    OUT_LEVEL_W-1:0] out_level,
    input  wire                       out_push,
    input  wire                       loop_idle,
    output wire                       m_tok_valid,
    output wire [              255:0] m_tok_window,
    output wire [               15:0] m_tok_mu,
    output wire [         SIDE_W-1:0] m_tok_side,
    output wire                       drop_start,
    output wire [               15:0] tim_k1,
    output wire [               15:0] tim_k2,
    output wire [               15:0] agc_k,
    output wire [               15:0] agc_target,
    output wire [               15:0] agc_floor,
    output wire [               23:0] ratio,
    output wire                       busy
);

  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer LOOP_DELAY = `HHB_TIM_LOOP_DELAY;
  localparam integer LEAD = `HHB_REPLAY_LEAD;
  localparam integer TAPS = 8;
  localparam integer BASE_TAP = 3;
  localparam integer FRAC_W = 24;
  localparam integer POS_W = 44;
  localparam integer STEP_W = 26;
  localparam integer DIFF_W = 5;
  localparam integer NEG_W = 9;
  localparam integer TOKEN_COUNT_W = 7;
  localparam integer INFLIGHT_W = 7;
  localparam integer PREFETCH_W = 34;
  localparam integer ANSWER_W = 32;
  localparam integer PRODUCT_W = ANSWER_W + 24;
  localparam integer ANSWER_SHIFT = 14;

  // token counts from the first interpolant of a pass
  localparam [TOKEN_COUNT_W-1:0] PASS1_EMIT = 24;
  localparam [TOKEN_COUNT_W-1:0] PASS1_FIRST = 12;
  localparam [TOKEN_COUNT_W-1:0] PASS2_LOOP = 24;
  localparam [TOKEN_COUNT_W-1:0] PASS2_EMIT = 26;
  localparam integer LOOP_STEP_AT = 2 * LOOP_DELAY + 27;
  localparam integer PAYLOAD_AT = 2 * LEAD + 14;
  localparam [TOKEN_COUNT_W-1:0] PASS2_LOOP_STEP = LOOP_STEP_AT[TOKEN_COUNT_W-1:0];
  localparam [TOKEN_COUNT_W-1:0] PASS2_PAYLOAD = PAYLOAD_AT[TOKEN_COUNT_W-1:0];
  localparam [TOKEN_COUNT_W-1:0] COUNT_MAX = {TOKEN_COUNT_W{1'b1}};
  localparam [3:0] PASS1_TAIL = 4'd11;
  localparam [3:0] PASS2_TAIL = 4'd10;
  localparam integer PASS1_BACK = 4 * 12;
  localparam integer PASS2_BACK = 4 * (2 * LEAD + 14);
  localparam [POS_W-1:0] PASS1_SPAN = {{(POS_W - 32) {1'b0}}, PASS1_BACK[31:0]};
  localparam [POS_W-1:0] PASS2_SPAN = {{(POS_W - 32) {1'b0}}, PASS2_BACK[31:0]};

  // read engine states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_JOB = 4'd1;
  localparam [3:0] ST_SOB = 4'd2;
  localparam [3:0] ST_OPEN = 4'd3;
  localparam [3:0] ST_START = 4'd4;
  localparam [3:0] ST_RUN = 4'd5;
  localparam [3:0] ST_WAIT = 4'd6;
  localparam [3:0] ST_SETUP = 4'd7;
  localparam [3:0] ST_PRESET = 4'd8;
  localparam [3:0] ST_SOR = 4'd9;
  localparam [3:0] ST_DISCARD = 4'd10;
  localparam [3:0] ST_EOB = 4'd11;
  localparam [3:0] ST_ALIGN = 4'd12;
  localparam [3:0] ST_EOP = 4'd13;

  // marker fields
  wire mark_is_end = s_mark_data[MARK_W-1];
  wire [TAG_W-1:0] mark_tag = s_mark_data[MARK_W-2-:TAG_W];
  wire [COUNT_W-1:0] mark_pos = s_mark_data[COUNT_W:1];
  wire mark_ovf = s_mark_data[0];
  wire end_known = s_mark_valid && mark_is_end;

  reg [3:0] state_reg;
  reg [`HHB_RSMP_JOB_W-1:0] job_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [COUNT_W-1:0] base_reg;
  reg [COUNT_W-1:0] free_reg;
  reg pass2_reg;
  reg signed [POS_W-1:0] start_reg;
  reg [ANSWER_W-1:0] answer_reg;
  reg [PRODUCT_W-1:0] product_reg;
  reg [POS_W-1:0] back_reg;
  reg [POS_W-1:0] uw_start_reg;

  wire [23:0] step_field = job_reg[`HHB_RSMP_JOB_STEP];
  wire [STEP_W-1:0] nominal_step = {step_field, 2'b00};

  assign ratio = step_field;
  assign tim_k1 = job_reg[`HHB_RSMP_JOB_TIM_K1];
  assign tim_k2 = job_reg[`HHB_RSMP_JOB_TIM_K2];
  assign agc_k = job_reg[`HHB_RSMP_JOB_AGC_K];
  assign agc_target = job_reg[`HHB_RSMP_JOB_AGC_TARGET];
  assign agc_floor = job_reg[`HHB_RSMP_JOB_AGC_FLOOR];
  assign free_count = free_reg;

  // output credit, every token holds one place until its beat is in the FIFO
  reg [INFLIGHT_W-1:0] inflight_reg;
  localparam integer CREDIT_LIMIT = OUT_DEPTH - 2;
  localparam [OUT_LEVEL_W:0] CREDITS = CREDIT_LIMIT[OUT_LEVEL_W:0];
  wire [OUT_LEVEL_W:0] committed = {1'b0, out_level} + {1'b0, inflight_reg};
  wire credit = committed < CREDITS;

  // sample prefetch
  wire pf_valid;
  wire pf_ready;
  wire [PREFETCH_W-1:0] pf_data;
  wire [2:0] pf_level;
  // verilator lint_off UNUSEDSIGNAL
  // the fetch is limited by the level, so the prefetch queue never refuses
  wire pf_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  reg fetch_valid_reg;
  reg fetch_real_reg;
  reg fetch_beyond_reg;
  reg [NEG_W-1:0] neg_reg;
  reg [COUNT_W-1:0] read_reg;
  reg past_end_reg;
  wire pass_start = (state_reg == ST_START);
  wire running = (state_reg == ST_RUN);
  wire room = ({1'b0, pf_level} + {3'b000, fetch_valid_reg}) < 4'd4;
  wire fetch_neg = running && room && (neg_reg != {NEG_W{1'b0}});
  wire at_end = past_end_reg || (end_known && (read_reg == mark_pos));
  wire fetch_beyond = running && room && !fetch_neg && at_end;
  wire fetch_real = running && room && !fetch_neg && !at_end && (read_reg != write_count);

  assign rd_en   = fetch_real;
  assign rd_addr = read_reg[ADDR_W-1:0];

  always @(posedge clk) begin
    if (rst || pass_start) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= fetch_neg || fetch_beyond || fetch_real;
    end
    fetch_real_reg   <= fetch_real;
    fetch_beyond_reg <= fetch_beyond;
  end

  hhb_fifo #(
      .WIDTH  (PREFETCH_W),
      .DEPTH  (4),
      .LEVEL_W(3)
  ) u_prefetch (
      .clk    (clk),
      .rst    (rst || pass_start),
      .s_valid(fetch_valid_reg),
      .s_ready(pf_in_ready),
      .s_data ({fetch_beyond_reg, fetch_real_reg, fetch_real_reg ? rd_data : 32'd0}),
      .m_valid(pf_valid),
      .m_ready(pf_ready),
      .m_data (pf_data),
      .level  (pf_level)
  );

  // interpolator window, tap 0 oldest, each tap {beyond, real, sample}
  reg [PREFETCH_W-1:0] window_reg[0:TAPS-1];
  reg signed [DIFF_W-1:0] diff_reg;
  reg [FRAC_W-1:0] frac_reg;
  reg [TOKEN_COUNT_W-1:0] count_reg;
  reg parity_reg;
  reg end_found_reg;
  reg [3:0] tail_reg;
  reg [STEP_W-1:0] next_step_reg;
  reg next_step_ready_reg;
  reg [STEP_W-1:0] symbol_step_reg;

  wire base_beyond = window_reg[BASE_TAP][PREFETCH_W-1];
  wire loop_step = pass2_reg && parity_reg && (count_reg >= PASS2_LOOP_STEP);
  // a loop step that arrives while the engine waits for it is used in the same cycle
  wire step_direct = loop_step && !next_step_ready_reg;
  wire [STEP_W-1:0] loop_step_value = next_step_ready_reg ? next_step_reg : s_step_data;
  wire [STEP_W-1:0] step_use = !pass2_reg ? nominal_step :
      !parity_reg ? symbol_step_reg : loop_step ? loop_step_value : nominal_step;
  wire step_ok = !loop_step || next_step_ready_reg || s_step_valid;
  wire uw_take = s_uw_valid && s_uw_ready;
  wire issue = running && (diff_reg == {DIFF_W{1'b0}}) && credit && step_ok && !uw_take;
  wire [STEP_W-1:0] frac_sum = {2'b00, frac_reg} + step_use;
  wire [1:0] carry = frac_sum[FRAC_W+1:FRAC_W];
  wire signed [DIFF_W-1:0] diff_after = diff_reg + (issue ? $signed({3'b000, carry}) : 0);
  wire shift = running && (diff_after > 0) && pf_valid;

  // end of pass and beat attributes of the matched-filter output this token completes
  wire end_hit_p1 = !pass2_reg && (count_reg >= PASS1_FIRST) && base_beyond;
  wire end_hit_p2 = pass2_reg && !parity_reg && (count_reg >= PASS2_PAYLOAD) && base_beyond;
  wire end_hit = !end_found_reg && (end_hit_p1 || end_hit_p2);
  wire last_token = end_found_reg && (tail_reg == 4'd1);
  wire emit = pass2_reg ? (!parity_reg && (count_reg >= PASS2_EMIT)) : (count_reg >= PASS1_EMIT);
  wire loop_use = pass2_reg && (count_reg >= PASS2_LOOP);

  assign pf_ready = shift;
  assign s_step_ready = !next_step_ready_reg || (issue && loop_step);
  assign s_uw_ready = running ? !pass2_reg : ((state_reg == ST_EOP) || (state_reg == ST_WAIT));
  assign drop_start = uw_take;

  // the EOB of a pass 2 waits until the loop has taken the last symbol, so the integral is final
  wire loop_settled = !pass2_reg || ((inflight_reg == {INFLIGHT_W{1'b0}}) && loop_idle);

  // token issue
  wire marker_issue = credit && (((state_reg == ST_SOB) || (state_reg == ST_SOR)) ||
      ((state_reg == ST_EOB) && end_known && loop_settled) || ((state_reg == ST_EOP) && !uw_take));
  wire [KIND_W-1:0] marker_kind = (state_reg == ST_SOB) ? `HHB_KIND_SOB :
      (state_reg == ST_SOR) ? `HHB_KIND_SOR : (state_reg == ST_EOP) ? `HHB_KIND_EOP : `HHB_KIND_EOB;
  wire marker_pass1 = (state_reg == ST_EOP);
  wire marker_ovf = (state_reg == ST_EOB) && mark_ovf;
  wire beat_issue = marker_issue || (issue && emit);

  // the interpolator multiplies the window register directly, so a token leaves in its issue cycle
  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_token
      assign m_tok_window[tap*32+:32] = window_reg[tap][31:0];
    end
  endgenerate

  assign m_tok_valid = issue || marker_issue;
  assign m_tok_mu = frac_reg[FRAC_W-1-:16];
  assign m_tok_side = marker_issue ? {marker_kind, tag_reg, marker_ovf, marker_pass1, 3'b000} :
      {`HHB_KIND_DATA, tag_reg, 1'b0, !pass2_reg, emit, loop_use, !parity_reg};

  always @(posedge clk) begin
    if (rst) begin
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else if (beat_issue && !out_push) begin
      inflight_reg <= inflight_reg + 1'b1;
    end else if (!beat_issue && out_push) begin
      inflight_reg <= inflight_reg - 1'b1;
    end
  end

  // interpolator control
  integer slot;

  always @(posedge clk) begin
    if (shift) begin
      for (slot = 0; slot < TAPS - 1; slot = slot + 1) begin
        window_reg[slot] <= window_reg[slot+1];
      end
      window_reg[TAPS-1] <= pf_data;
    end else if (pass_start) begin
      for (slot = 0; slot < TAPS; slot = slot + 1) begin
        window_reg[slot] <= {PREFETCH_W{1'b0}};
      end
    end
  end

  wire signed [POS_W-FRAC_W-1:0] start_base = start_reg[POS_W-1:FRAC_W];
  wire signed [POS_W-FRAC_W-1:0] first_fetch = start_base - BASE_TAP[POS_W-FRAC_W-1:0];
  wire first_negative = first_fetch[POS_W-FRAC_W-1];
  wire [NEG_W-1:0] first_neg_count = -first_fetch[NEG_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      diff_reg <= {DIFF_W{1'b0}};
      frac_reg <= {FRAC_W{1'b0}};
      count_reg <= {TOKEN_COUNT_W{1'b0}};
      parity_reg <= 1'b0;
      end_found_reg <= 1'b0;
      tail_reg <= 4'd0;
      neg_reg <= {NEG_W{1'b0}};
      read_reg <= {COUNT_W{1'b0}};
      past_end_reg <= 1'b0;
      next_step_ready_reg <= 1'b0;
    end else if (pass_start) begin
      diff_reg <= TAPS[DIFF_W-1:0];
      frac_reg <= start_reg[FRAC_W-1:0];
      count_reg <= {TOKEN_COUNT_W{1'b0}};
      parity_reg <= 1'b0;
      end_found_reg <= 1'b0;
      tail_reg <= 4'd0;
      past_end_reg <= 1'b0;
      next_step_ready_reg <= 1'b0;
      symbol_step_reg <= nominal_step;
      if (first_negative) begin
        neg_reg  <= first_neg_count;
        read_reg <= base_reg;
      end else begin
        neg_reg  <= {NEG_W{1'b0}};
        read_reg <= base_reg + first_fetch[COUNT_W-1:0];
      end
    end else begin
      diff_reg <= diff_after - (shift ? 1 : 0);
      if (fetch_neg) begin
        neg_reg <= neg_reg - 1'b1;
      end
      if (fetch_real) begin
        read_reg <= read_reg + 1'b1;
      end
      if (fetch_beyond) begin
        past_end_reg <= 1'b1;
      end
      if (s_step_valid && s_step_ready && !(issue && step_direct)) begin
        next_step_reg <= s_step_data;
        next_step_ready_reg <= 1'b1;
      end else if (issue && loop_step) begin
        next_step_ready_reg <= 1'b0;
      end
      if (issue) begin
        frac_reg   <= frac_sum[FRAC_W-1:0];
        parity_reg <= !parity_reg;
        if (count_reg != COUNT_MAX) begin
          count_reg <= count_reg + 1'b1;
        end
        if (parity_reg) begin
          symbol_step_reg <= step_use;
        end
        if (end_hit) begin
          end_found_reg <= 1'b1;
          tail_reg <= pass2_reg ? PASS2_TAIL : PASS1_TAIL;
        end else if (end_found_reg) begin
          tail_reg <= tail_reg - 1'b1;
        end
      end
    end
  end

  // read engine
  wire [COUNT_W-1:0] pass2_free = first_negative ? base_reg : base_reg + first_fetch[COUNT_W-1:0];
  wire signed [PRODUCT_W-ANSWER_SHIFT:0] uw_position = $signed(
      {1'b0, product_reg[PRODUCT_W-1:ANSWER_SHIFT]}
  ) + $signed(
      {{(PRODUCT_W - ANSWER_SHIFT) {1'b0}}, product_reg[ANSWER_SHIFT-1]}
  );

  assign s_job_ready = (state_reg == ST_IDLE) && s_mark_valid && !mark_is_end;
  assign s_mark_ready = ((state_reg == ST_IDLE) && (mark_is_end || s_job_valid)) ||
      ((state_reg == ST_EOB) && marker_issue);
  assign m_job_valid = (state_reg == ST_JOB);

  always @(posedge clk) begin
    if (rst) begin
      pass2_reg <= 1'b0;
      free_reg  <= {COUNT_W{1'b0}};
      base_reg  <= {COUNT_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (s_mark_valid && mark_is_end) begin
            // an end marker without a start is released
            free_reg <= mark_pos;
          end else if (s_mark_valid && s_job_valid) begin
            job_reg   <= s_job_data;
            tag_reg   <= mark_tag;
            base_reg  <= mark_pos;
            free_reg  <= mark_pos;
            pass2_reg <= 1'b0;
            state_reg <= ST_JOB;
          end
        end
        ST_JOB: begin
          back_reg <= {20'd0, step_field} * PASS1_SPAN;
          if (m_job_ready) begin
            state_reg <= ST_SOB;
          end
        end
        ST_SOB: begin
          if (marker_issue) begin
            state_reg <= ST_OPEN;
          end
        end
        ST_OPEN: begin
          start_reg <= -$signed(back_reg);
          if (end_known && (mark_pos == base_reg)) begin
            state_reg <= ST_EOB;
          end else if (end_known || (write_count != base_reg)) begin
            state_reg <= ST_START;
          end
        end
        ST_START: begin
          if (pass2_reg) begin
            free_reg <= pass2_free;
          end
          state_reg <= ST_RUN;
        end
        ST_RUN: begin
          if (uw_take) begin
            answer_reg <= {s_uw_pos, s_uw_frac};
            state_reg  <= s_uw_found ? ST_SETUP : ST_DISCARD;
          end else if (issue && last_token) begin
            state_reg <= pass2_reg ? ST_EOB : ST_EOP;
          end
          if (pass2_reg && shift && window_reg[0][32]) begin
            free_reg <= free_reg + 1'b1;
          end
        end
        ST_EOP: begin
          if (uw_take) begin
            answer_reg <= {s_uw_pos, s_uw_frac};
            state_reg  <= s_uw_found ? ST_SETUP : ST_DISCARD;
          end else if (marker_issue) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (uw_take) begin
            answer_reg <= {s_uw_pos, s_uw_frac};
            state_reg  <= s_uw_found ? ST_SETUP : ST_DISCARD;
          end
        end
        ST_SETUP: begin
          product_reg <= answer_reg * step_field;
          back_reg <= {20'd0, step_field} * PASS2_SPAN;
          state_reg <= ST_ALIGN;
        end
        ST_ALIGN: begin
          uw_start_reg <= {1'b0, uw_position};
          state_reg <= ST_PRESET;
        end
        ST_PRESET: begin
          start_reg <= $signed(uw_start_reg) - $signed(back_reg);
          pass2_reg <= 1'b1;
          state_reg <= ST_SOR;
        end
        ST_SOR: begin
          if (marker_issue) begin
            state_reg <= ST_START;
          end
        end
        ST_DISCARD: begin
          // samples after a known end belong to the next burst
          free_reg <= end_known ? mark_pos : write_count;
          if (end_known) begin
            state_reg <= ST_EOB;
          end
        end
        ST_EOB: begin
          if (marker_issue) begin
            free_reg  <= mark_pos;
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end

    // m_job_valid is decoded from the state, so the state is reset with the valids
    if (valid_rst) begin
      state_reg <= ST_IDLE;
    end
  end

  // outgoing job
  reg  job_ovf_held_reg;
  reg  job_ovf_reg;
  wire job_ovf_live = end_known ? mark_ovf : write_ovf;
  wire job_ovf = job_ovf_held_reg ? job_ovf_reg : job_ovf_live;

  // OVF is fixed in the first cycle of the offer, because a later drop or end
  // marker must not change a job that is still waiting to be taken
  always @(posedge clk) begin
    if (rst || (state_reg != ST_JOB)) begin
      job_ovf_held_reg <= 1'b0;
    end else begin
      job_ovf_held_reg <= 1'b1;
    end
    if (!job_ovf_held_reg) begin
      job_ovf_reg <= job_ovf_live;
    end
  end

  assign m_job_data = {job_ovf, job_reg[`HHB_RSMP_JOB_ONWARD]};
  assign busy = (state_reg != ST_IDLE) || s_mark_valid || (inflight_reg != {INFLIGHT_W{1'b0}});

endmodule
