`include "hhb_defs.vh"

module hhb_rsmp (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       soft_rst,
    input  wire                       s_smp_tvalid,
    // bits [15:12] and [31:28] only repeat the sign
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               31:0] s_smp_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_smp_sob,
    input  wire                       s_smp_eob,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    input  wire [ `HHB_CTL_JOB_W-1:0] s_job_data,
    output wire                       m_job_valid,
    input  wire                       m_job_ready,
    output wire [`HHB_RSMP_JOB_W-1:0] m_job_data,
    output wire                       m_smp_tvalid,
    output wire [               31:0] m_smp_tdata,
    output wire [                2:0] m_smp_tkind,
    output wire                       busy
);

  localparam integer JOB_W = `HHB_RSMP_JOB_W;

  // the halfband taps of the shared table are used in hhb_rsmp_hb only
  /* verilator lint_off UNUSEDPARAM */
  `include "gen/hhb_rsmp_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer RAW_W = 12;
  localparam integer ITEM_W = 56;
  localparam integer STATE_W = 230;
  localparam integer TOKEN_W = 3;
  localparam integer ENTRY_W = TOKEN_W + 1 + ITEM_W;
  localparam integer DATA_DEPTH = 128;
  localparam integer DATA_ADDR_W = 7;
  localparam integer DATA_LEVEL_W = 8;
  localparam integer SHADOW_DEPTH = 8;
  localparam integer SHADOW_LEVEL_W = 4;
  localparam integer BURSTS = 4;
  localparam integer BURST_LEVEL_W = 3;
  localparam integer CFG_W = TAG_W + 5 + 2;
  localparam integer COUNT_W = 34;
  localparam integer LEFT_W = 6;
  localparam [BURST_LEVEL_W-1:0] BURSTS_FULL = 3'd4;

  // ready thresholds, see the front end chapter
  localparam [DATA_LEVEL_W-1:0] DATA_ROOM = 8'd40;
  localparam [SHADOW_LEVEL_W-1:0] SHADOW_ROOM = 4'd4;

  // tokens in the sample queue
  localparam [TOKEN_W-1:0] TOKEN_NONE = 3'd0;
  localparam [TOKEN_W-1:0] TOKEN_START = 3'd1;
  localparam [TOKEN_W-1:0] TOKEN_SWITCH = 3'd2;
  localparam [TOKEN_W-1:0] TOKEN_END = 3'd3;
  localparam [TOKEN_W-1:0] TOKEN_EMPTY = 3'd4;
  localparam [TOKEN_W-1:0] TOKEN_END_SHADOW = 3'd5;

  // output sequencer states
  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_SOB = 3'd1;
  localparam [2:0] SEQ_RUN = 3'd2;
  localparam [2:0] SEQ_SHADOW = 3'd3;
  localparam [2:0] SEQ_ZERO = 3'd4;
  localparam [2:0] SEQ_EOB = 3'd5;

  // The valid outputs come straight from flops cleared by valid_rst, because a
  // reset input arrives too late for a gate ahead of an output. hhb_tim ignores
  // both valids in the first reset cycle.
  wire rst_in;
  wire rst;
  wire valid_rst;
  wire port_open;

  hhb_rst_port u_rst (
      .clk      (clk),
      .rst_n    (rst_n),
      .soft_rst (soft_rst),
      .rst_in   (rst_in),
      .rst      (rst),
      .valid_rst(valid_rst),
      .port_open(port_open)
  );

  // input events
  reg job_ready_reg;
  reg take_ready_reg;
  reg active_reg;
  reg [4:0] ratio_reg;

  wire job_take = s_job_valid && take_ready_reg && port_open;
  wire start = s_smp_sob && s_smp_tvalid;
  wire late = job_take && !s_smp_sob;
  wire switch_burst = start && active_reg;
  wire end_alone = s_smp_eob && active_reg && !start;
  wire [4:0] new_ratio = s_job_data[`HHB_CTL_JOB_CIC_R];
  wire own_sample = active_reg && s_smp_tvalid && !s_smp_eob && !start;
  wire old_unit = (ratio_reg == 5'd1);

  // a burst that ends by its length uses the shadow when it is free and
  // otherwise flushes in place, which holds off the next start
  reg [LEFT_W-1:0] shadow_left_reg;
  wire [SHADOW_LEVEL_W-1:0] shadow_level;
  wire shadow_free = (shadow_left_reg == {LEFT_W{1'b0}}) && (shadow_level <= SHADOW_ROOM);
  wire end_in_place = end_alone && !old_unit && !shadow_free;

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      ratio_reg  <= 5'd1;
    end else if (start) begin
      active_reg <= 1'b1;
      ratio_reg  <= new_ratio;
    end else if (s_smp_eob) begin
      active_reg <= 1'b0;
    end
  end

  // flush in place after a burst that ends by its length
  reg [LEFT_W-1:0] flush_left_reg;
  reg end_pending_reg;
  wire flush_step = (flush_left_reg != {LEFT_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      flush_left_reg  <= {LEFT_W{1'b0}};
      end_pending_reg <= 1'b0;
    end else begin
      if (end_in_place) begin
        flush_left_reg <= {ratio_reg[3:0], 2'b00} - 1'b1;
      end else if (flush_step) begin
        flush_left_reg <= flush_left_reg - 1'b1;
      end
      end_pending_reg <= flush_step && (flush_left_reg == {{(LEFT_W - 1) {1'b0}}, 1'b1});
    end
  end

  // main CIC
  wire [STATE_W-1:0] main_state;
  wire main_valid;
  wire [ITEM_W-1:0] main_data;
  wire main_start = start && (new_ratio != 5'd1);
  wire main_step = (own_sample && !old_unit) || flush_step;
  wire [4:0] main_ratio = start ? new_ratio : ratio_reg;

  hhb_rsmp_cic u_main (
      .clk       (clk),
      .rst       (rst),
      .ratio     (main_ratio),
      .start     (main_start),
      .load      (1'b0),
      .load_state({STATE_W{1'b0}}),
      .step      (main_step),
      .s_data    (flush_step ? 24'd0 : {s_smp_tdata[16+:RAW_W], s_smp_tdata[0+:RAW_W]}),
      .state     (main_state),
      .m_valid   (main_valid),
      .m_data    (main_data)
  );

  // shadow CIC, finishes the outgoing burst after a switch
  reg [4:0] shadow_ratio_reg;
  reg shadow_last_reg;
  wire shadow_load = (switch_burst || (end_alone && shadow_free)) && !old_unit;
  wire shadow_step = (shadow_left_reg != {LEFT_W{1'b0}});
  wire shadow_valid;
  wire [ITEM_W-1:0] shadow_data;
  // the shadow state is never copied back
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STATE_W-1:0] shadow_state;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst) begin
      shadow_left_reg  <= {LEFT_W{1'b0}};
      shadow_ratio_reg <= 5'd2;
      shadow_last_reg  <= 1'b0;
    end else begin
      if (shadow_load) begin
        shadow_left_reg  <= {ratio_reg[3:0], 2'b00} - 1'b1;
        shadow_ratio_reg <= ratio_reg;
      end else if (shadow_step) begin
        shadow_left_reg <= shadow_left_reg - 1'b1;
      end
      shadow_last_reg <= ({1'b0, shadow_left_reg} <= {2'b00, shadow_ratio_reg});
    end
  end

  hhb_rsmp_cic u_shadow (
      .clk       (clk),
      .rst       (rst),
      .ratio     (shadow_ratio_reg),
      .start     (1'b0),
      .load      (shadow_load),
      .load_state(main_state),
      .step      (shadow_step),
      .s_data    (24'd0),
      .state     (shadow_state),
      .m_valid   (shadow_valid),
      .m_data    (shadow_data)
  );

  // sample pairs at R = 1
  reg hold_valid_reg;
  reg [2*RAW_W-1:0] hold_reg;
  reg pair_valid_reg;
  reg [ITEM_W-1:0] pair_reg;
  wire [2*RAW_W-1:0] raw_sample = {s_smp_tdata[16+:RAW_W], s_smp_tdata[0+:RAW_W]};
  wire burst_end = switch_burst || end_alone;
  wire pad_valid = burst_end && old_unit && hold_valid_reg;
  wire [ITEM_W-1:0] pad_item = {{(ITEM_W - 4 * RAW_W) {1'b0}}, {(2 * RAW_W) {1'b0}}, hold_reg};

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= 1'b0;
      if (start && new_ratio == 5'd1) begin
        hold_valid_reg <= 1'b1;
        hold_reg <= raw_sample;
      end else if (burst_end) begin
        hold_valid_reg <= 1'b0;
      end else if (own_sample && old_unit) begin
        if (hold_valid_reg) begin
          hold_valid_reg <= 1'b0;
          pair_valid_reg <= 1'b1;
          pair_reg <= {{(ITEM_W - 4 * RAW_W) {1'b0}}, raw_sample, hold_reg};
        end else begin
          hold_valid_reg <= 1'b1;
          hold_reg <= raw_sample;
        end
      end
    end
  end

  // tokens
  reg token_valid_reg;
  reg [TOKEN_W-1:0] token_reg;
  reg token_item_valid_reg;
  reg [ITEM_W-1:0] token_item_reg;

  always @(posedge clk) begin
    if (rst) begin
      token_valid_reg <= 1'b0;
    end else begin
      token_valid_reg <= 1'b0;
      token_item_valid_reg <= pad_valid;
      token_item_reg <= pad_item;
      if (switch_burst) begin
        token_valid_reg <= 1'b1;
        token_reg <= TOKEN_SWITCH;
      end else if (start) begin
        token_valid_reg <= 1'b1;
        token_reg <= TOKEN_START;
      end else if (end_alone && old_unit) begin
        token_valid_reg <= 1'b1;
        token_reg <= TOKEN_END;
      end else if (end_alone && shadow_free) begin
        token_valid_reg <= 1'b1;
        token_reg <= TOKEN_END_SHADOW;
      end else if (end_pending_reg) begin
        token_valid_reg <= 1'b1;
        token_reg <= TOKEN_END;
      end else if (late) begin
        token_valid_reg <= 1'b1;
        token_reg <= TOKEN_EMPTY;
      end
    end
  end

  // sample queue, the producers never meet in one cycle
  wire data_push = token_valid_reg || main_valid || pair_valid_reg;
  wire [ENTRY_W-1:0] data_entry =
      token_valid_reg ? {token_reg, token_item_valid_reg, token_item_reg} :
      main_valid ? {TOKEN_NONE, 1'b1, main_data} : {TOKEN_NONE, 1'b1, pair_reg};
  wire data_valid;
  wire data_pop;
  wire [ENTRY_W-1:0] data_head;
  wire [DATA_LEVEL_W-1:0] data_level;
  // never full by construction, the bound checker reads the flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_room;
  /* verilator lint_on UNUSEDSIGNAL */

  hhb_rsmp_queue #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (DATA_DEPTH),
      .ADDR_W (DATA_ADDR_W),
      .LEVEL_W(DATA_LEVEL_W)
  ) u_data_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(data_push),
      .s_ready(data_room),
      .s_data (data_entry),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data (data_head),
      .level  (data_level)
  );

  wire shadow_head_valid;
  wire shadow_pop;
  wire [ITEM_W:0] shadow_head;
  // never full by construction, the bound checker reads the flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire shadow_room;
  /* verilator lint_on UNUSEDSIGNAL */

  hhb_fifo #(
      .WIDTH  (ITEM_W + 1),
      .DEPTH  (SHADOW_DEPTH),
      .LEVEL_W(SHADOW_LEVEL_W)
  ) u_shadow_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(shadow_valid),
      .s_ready(shadow_room),
      .s_data ({shadow_last_reg, shadow_data}),
      .m_valid(shadow_head_valid),
      .m_ready(shadow_pop),
      .m_data (shadow_head),
      .level  (shadow_level)
  );

  // per-burst settings, held from the job handshake until the EOB leaves
  wire cfg_pop;
  wire [CFG_W-1:0] cfg_head;
  wire cfg_valid;
  wire [BURST_LEVEL_W-1:0] cfg_level;
  // never full by construction, the bound checker reads the flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire cfg_room;
  /* verilator lint_on UNUSEDSIGNAL */

  hhb_fifo #(
      .WIDTH  (CFG_W),
      .DEPTH  (BURSTS),
      .LEVEL_W(BURST_LEVEL_W)
  ) u_cfg_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(job_take),
      .s_ready(cfg_room),
      .s_data ({s_job_data[`HHB_CTL_JOB_HB], new_ratio, s_job_data[`HHB_CTL_JOB_TAG]}),
      .m_valid(cfg_valid),
      .m_ready(cfg_pop),
      .m_data (cfg_head),
      .level  (cfg_level)
  );

  // job for hhb_tim, offered from the cycle after it is taken
  reg job_valid_reg;
  reg [JOB_W-1:0] job_data_reg;
  wire job_pop = m_job_valid && m_job_ready;

  always @(posedge clk) begin
    if (valid_rst) begin
      job_valid_reg <= 1'b0;
    end else if (job_take) begin
      job_valid_reg <= 1'b1;
    end else if (job_pop) begin
      job_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      job_data_reg <= s_job_data[`HHB_CTL_JOB_ONWARD];
    end
  end

  assign m_job_valid = job_valid_reg;
  assign m_job_data  = job_data_reg;

  // ready a cycle ahead, from the state this cycle leaves for the next
  // An end of burst in the next cycle is not known yet, so an active burst
  // needs the shadow whether it ends there or not.
  wire burst_next = start || (active_reg && !s_smp_eob);
  wire job_free_next = !job_take && (!job_valid_reg || m_job_ready);
  wire cfg_room_next = (cfg_level < BURSTS_FULL) || (cfg_valid && cfg_pop);
  wire [DATA_LEVEL_W-1:0] data_level_next = data_level + {{(DATA_LEVEL_W - 1) {1'b0}}, data_push} -
      {{(DATA_LEVEL_W - 1) {1'b0}}, data_pop};
  wire [SHADOW_LEVEL_W-1:0] shadow_level_next = shadow_level +
      {{(SHADOW_LEVEL_W - 1) {1'b0}}, shadow_valid} - {{(SHADOW_LEVEL_W - 1) {1'b0}}, shadow_pop};
  wire shadow_idle_next = !shadow_load && (shadow_left_reg <= {{(LEFT_W - 1) {1'b0}}, 1'b1});
  wire shadow_free_next = shadow_idle_next && (shadow_level_next <= SHADOW_ROOM);

  // a take needs both readies of the cycle before, as in hhb_ctl
  // In the cycle after the reset inputs fall the state is still stale, so the
  // ready of an empty unit is loaded and s_job_ready rises as before.
  always @(posedge clk) begin
    if (rst_in) begin
      job_ready_reg  <= 1'b0;
      take_ready_reg <= 1'b0;
    end else if (rst) begin
      job_ready_reg  <= 1'b1;
      take_ready_reg <= 1'b0;
    end else begin
      job_ready_reg <= cfg_room_next && job_free_next && !end_in_place && !flush_step &&
          (data_level_next <= DATA_ROOM) && (!burst_next || shadow_free_next);
      take_ready_reg <= job_ready_reg && m_job_ready;
    end
  end

  assign s_job_ready = job_ready_reg;

  // output sequencer
  reg [2:0] seq_reg;
  reg next_sob_reg;
  reg empty_reg;
  reg item_done_reg;
  reg [TAG_W-1:0] tag_reg;
  reg unit_reg;
  reg [1:0] halfbands_reg;
  reg [3:0] shift_reg;
  reg [15:0] gain_reg;
  reg [63:0] coef_reg;
  reg [COUNT_W-1:0] items_reg;
  reg [COUNT_W-1:0] emitted_reg;
  reg [COUNT_W-1:0] length_reg;
  reg [COUNT_W-1:0] target_reg;
  reg [1:0] target_wait_reg;
  reg target_valid_reg;
  reg [BURST_LEVEL_W-1:0] passed_reg;

  wire [TOKEN_W-1:0] head_token = data_head[ENTRY_W-1-:TOKEN_W];
  wire head_item = data_head[ITEM_W] && !item_done_reg;
  wire [ITEM_W-1:0] head_data = data_head[ITEM_W-1:0];
  wire [4:0] cfg_ratio = cfg_head[TAG_W+:5];

  // S - 4 lies in 0..12 for R >= 2 and is unused at R = 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] cfg_shift = rsmp_cic_shift(cfg_ratio) - 5'd4;
  /* verilator lint_on UNUSEDSIGNAL */

  wire feed_fifo = (seq_reg == SEQ_RUN) && data_valid && head_item;
  wire token_now = data_valid && !head_item && (seq_reg == SEQ_RUN || seq_reg == SEQ_IDLE);
  wire feed_shadow = (seq_reg == SEQ_SHADOW) && shadow_head_valid;
  wire finished = target_valid_reg && (emitted_reg == target_reg);
  wire feed_zero = (seq_reg == SEQ_ZERO) && !finished;
  wire post_valid;
  wire [31:0] post_data;
  wire emit = post_valid && !finished;
  wire sob_go = (seq_reg == SEQ_SOB) && (passed_reg != {BURST_LEVEL_W{1'b0}});

  assign data_pop = token_now || (feed_fifo && (head_token == TOKEN_NONE));
  assign shadow_pop = feed_shadow;
  assign cfg_pop = (seq_reg == SEQ_EOB);

  always @(posedge clk) begin
    if (rst) begin
      seq_reg <= SEQ_IDLE;
      next_sob_reg <= 1'b0;
      empty_reg <= 1'b0;
      item_done_reg <= 1'b0;
    end else begin
      if (feed_fifo && head_token != TOKEN_NONE) begin
        item_done_reg <= 1'b1;
      end else if (token_now) begin
        item_done_reg <= 1'b0;
      end
      case (seq_reg)
        SEQ_IDLE: begin
          if (token_now) begin
            seq_reg   <= SEQ_SOB;
            empty_reg <= (head_token == TOKEN_EMPTY);
          end
        end
        SEQ_SOB: begin
          if (sob_go) begin
            seq_reg <= empty_reg ? SEQ_EOB : SEQ_RUN;
            next_sob_reg <= 1'b0;
          end
        end
        SEQ_RUN: begin
          if (token_now) begin
            next_sob_reg <= (head_token == TOKEN_SWITCH);
            empty_reg <= 1'b0;
            if ((head_token == TOKEN_SWITCH || head_token == TOKEN_END_SHADOW) && !unit_reg) begin
              seq_reg <= SEQ_SHADOW;
            end else begin
              seq_reg <= SEQ_ZERO;
            end
          end
        end
        SEQ_SHADOW: begin
          if (feed_shadow && shadow_head[ITEM_W]) begin
            seq_reg <= SEQ_ZERO;
          end
        end
        SEQ_ZERO: begin
          if (finished) begin
            seq_reg <= SEQ_EOB;
          end
        end
        default: begin
          seq_reg <= next_sob_reg ? SEQ_SOB : SEQ_IDLE;
        end
      endcase
    end
  end

  // settings of the burst in the shared stages
  always @(posedge clk) begin
    if (seq_reg == SEQ_SOB) begin
      tag_reg <= cfg_head[TAG_W-1:0];
      unit_reg <= (cfg_ratio == 5'd1);
      halfbands_reg <= cfg_head[TAG_W+5+:2];
      shift_reg <= cfg_shift[3:0];
      gain_reg <= rsmp_fine_gain(cfg_ratio);
      coef_reg <= {
        rsmp_droop_coef(cfg_ratio, 2'd3),
        rsmp_droop_coef(cfg_ratio, 2'd2),
        rsmp_droop_coef(cfg_ratio, 2'd1),
        rsmp_droop_coef(cfg_ratio, 2'd0)
      };
    end
  end

  // burst length, item count and output count
  wire [COUNT_W-1:0] half_length = {1'b0, length_reg[COUNT_W-1:1]};
  wire [COUNT_W-1:0] first_count = half_length + 9;

  always @(posedge clk) begin
    if (rst || seq_reg == SEQ_EOB) begin
      items_reg <= {COUNT_W{1'b0}};
      emitted_reg <= {COUNT_W{1'b0}};
      target_wait_reg <= 2'd0;
      target_valid_reg <= 1'b0;
    end else begin
      if (feed_fifo || feed_shadow) begin
        items_reg <= items_reg + 1'b1;
      end
      if (emit) begin
        emitted_reg <= emitted_reg + 1'b1;
      end
      if (seq_reg == SEQ_ZERO && target_wait_reg != 2'd3) begin
        target_wait_reg <= target_wait_reg + 1'b1;
      end
      target_valid_reg <= (target_wait_reg == 2'd2) || target_valid_reg;
    end
    length_reg <= unit_reg ? {items_reg[COUNT_W-2:0], 1'b0} : items_reg + 6;
    case (halfbands_reg)
      2'd0: target_reg <= length_reg;
      2'd1: target_reg <= first_count;
      default: target_reg <= {1'b0, first_count[COUNT_W-1:1]} + 9;
    endcase
  end

  wire post_rst = rst || (seq_reg == SEQ_EOB);

  hhb_rsmp_post u_post (
      .clk(clk),
      .rst(post_rst),
      .cfg_unit_ratio(unit_reg),
      .cfg_shift(shift_reg),
      .cfg_gain(gain_reg),
      .cfg_coef(coef_reg),
      .cfg_halfbands(halfbands_reg),
      .s_valid(feed_fifo || feed_shadow || feed_zero),
      .s_zero(feed_zero),
      .s_data(feed_zero ? {ITEM_W{1'b0}} : feed_shadow ? shadow_head[ITEM_W-1:0] : head_data),
      .m_valid(post_valid),
      .m_data(post_data)
  );

  // output beats
  reg out_valid_reg;
  reg [2:0] out_kind_reg;
  reg [31:0] out_data_reg;

  always @(posedge clk) begin
    if (valid_rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= sob_go || (seq_reg == SEQ_EOB) || emit;
    end
    if (seq_reg == SEQ_SOB) begin
      out_kind_reg <= `HHB_KIND_SOB;
      out_data_reg <= {16'd0, cfg_head[TAG_W-1:0]};
    end else if (seq_reg == SEQ_EOB) begin
      out_kind_reg <= `HHB_KIND_EOB;
      out_data_reg <= {16'd0, tag_reg};
    end else begin
      out_kind_reg <= `HHB_KIND_DATA;
      out_data_reg <= post_data;
    end
  end

  assign m_smp_tvalid = out_valid_reg;
  assign m_smp_tkind  = out_kind_reg;
  assign m_smp_tdata  = out_data_reg;

  // a SOB leaves only after its job has been passed on, and the burst waits
  // in the sample queue meanwhile
  always @(posedge clk) begin
    if (rst) begin
      passed_reg <= {BURST_LEVEL_W{1'b0}};
    end else begin
      passed_reg <= passed_reg + {{(BURST_LEVEL_W - 1) {1'b0}}, job_pop} -
          {{(BURST_LEVEL_W - 1) {1'b0}}, sob_go};
    end
  end

  // the state is stale until the registered reset has cleared it
  assign busy = !rst && (cfg_valid || job_valid_reg || active_reg || flush_step ||
      end_pending_reg || shadow_step || (data_level != {DATA_LEVEL_W{1'b0}}) ||
      (shadow_level != {SHADOW_LEVEL_W{1'b0}}) || (seq_reg != SEQ_IDLE) || token_valid_reg ||
      out_valid_reg);

endmodule
