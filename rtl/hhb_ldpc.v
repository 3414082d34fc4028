`include "hhb_defs.vh"

module hhb_ldpc (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       soft_rst,
    input  wire                       s_cw_tvalid,
    output wire                       s_cw_tready,
    input  wire [ `HHB_CW_BEAT_W-1:0] s_cw_tdata,
    input  wire [    `HHB_KIND_W-1:0] s_cw_tkind,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    input  wire [ `HHB_DIL_JOB_W-1:0] s_job_data,
    output wire                       m_job_valid,
    input  wire                       m_job_ready,
    output wire [ `HHB_DEC_JOB_W-1:0] m_job_data,
    output wire                       m_dec_tvalid,
    input  wire                       m_dec_tready,
    output wire [`HHB_DEC_BEAT_W-1:0] m_dec_tdata,
    output wire [    `HHB_KIND_W-1:0] m_dec_tkind,
    output wire                       busy
);

  localparam integer JOB_W = `HHB_DIL_JOB_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer DEC_W = `HHB_DEC_BEAT_W;
  localparam integer LLR_W = `HHB_LLR_W;
  localparam integer GROUPS = 4;
  localparam integer SLOTS = 2;
  localparam integer GROUP_LANES = 32;
  localparam integer P_W = 8;
  localparam integer COL_W = 5;
  localparam integer ITER_W = 6;
  localparam integer OFFSET_W = 4;
  localparam integer LAST_COL = `HHB_BASE_COLS - 1;
  localparam [ITER_W-1:0] ITER_LIMIT = 6'd32;

  // retirement queue entries
  localparam [1:0] RQ_SOB = 2'd0;
  localparam [1:0] RQ_CW = 2'd1;
  localparam [1:0] RQ_EOB = 2'd2;
  localparam integer RQ_W = 2 + `HHB_TAG_W;
  localparam integer RQ_DEPTH = 32;
  localparam integer RQ_LEVEL_W = 6;
  localparam integer JOBQ_ADDR_W = 4;
  localparam integer JOBQ_WORD_ADDR_W = 2;
  localparam integer OUT_W = `HHB_KIND_W + `HHB_DEC_BEAT_W;
  localparam integer OUT_DEPTH = 3;
  localparam integer OUT_LEVEL_W = 2;
  // the job store keeps the fields passed on, the results are added on the way out
  localparam integer JOB_KEEP_W = `HHB_DIL_JOB_ONWARD_W;

  // retirement states
  localparam [1:0] RS_HEAD = 2'd0;
  localparam [1:0] RS_DATA = 2'd1;
  localparam [1:0] RS_CWE = 2'd2;
  localparam [1:0] RS_JOB = 2'd3;

  // The valid outputs come straight from flops that clear at the end of the
  // first reset cycle, because a reset input arrives too late for a gate ahead
  // of an output. hhb_out drops whatever it takes in that cycle.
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

  // job queues
  wire job_in_room;
  wire job_in_valid;
  wire job_in_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the result fields of an incoming job are replaced on the way out
  wire [JOB_W-1:0] job_in_data;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] job_in_level;
  wire job_held_valid;
  wire job_held_ready;
  wire [JOB_KEEP_W-1:0] job_held_data;
  wire job_held_busy;
  wire job_held_pop;

  // retirement queue
  wire rq_push;
  wire rq_ready;
  reg [RQ_W-1:0] rq_push_data;
  wire rq_valid;
  wire rq_pop;
  wire [RQ_W-1:0] rq_data;
  wire [RQ_LEVEL_W-1:0] rq_level;

  // core status
  wire [GROUPS*SLOTS*GROUP_LANES-1:0] hd_data;
  wire [GROUPS*SLOTS-1:0] slot_idle;
  wire [GROUPS*SLOTS-1:0] slot_done;
  wire [GROUPS*SLOTS*ITER_W-1:0] slot_iter;
  wire [GROUPS*SLOTS-1:0] slot_pass;

  hhb_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (2),
      .LEVEL_W(2)
  ) u_job_in (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_job_valid && port_open),
      .s_ready(job_in_room),
      .s_data (s_job_data),
      .m_valid(job_in_valid),
      .m_ready(job_in_ready),
      .m_data (job_in_data),
      .level  (job_in_level)
  );

  // input side
  reg loading_reg;
  reg [COL_W-1:0] load_col_reg;
  reg load_slot_reg;
  reg [GROUPS-1:0] load_mask_reg;
  reg [1:0] load_base_reg;
  reg [1:0] cur_rate_reg;
  reg [1:0] cur_zsel_reg;
  reg [ITER_W-1:0] cur_max_iter_reg;
  reg [OFFSET_W-1:0] cur_offset_reg;

  // allocation of the next codeword
  reg alloc_found;
  reg alloc_slot;
  reg [1:0] alloc_base;
  reg [GROUPS-1:0] alloc_mask;

  integer slot_index;
  integer group_index;
  always @(*) begin
    alloc_found = 1'b0;
    alloc_slot  = 1'b0;
    alloc_base  = 2'd0;
    alloc_mask  = {GROUPS{1'b0}};
    for (slot_index = SLOTS - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      case (cur_zsel_reg)
        `HHB_Z_32: begin
          for (group_index = GROUPS - 1; group_index >= 0; group_index = group_index - 1) begin
            if (slot_idle[group_index*SLOTS+slot_index]) begin
              alloc_found = 1'b1;
              alloc_slot  = slot_index[0];
              alloc_base  = group_index[1:0];
              alloc_mask  = 4'b0001 << group_index;
            end
          end
        end
        `HHB_Z_64: begin
          for (group_index = GROUPS - 2; group_index >= 0; group_index = group_index - 2) begin
            if (slot_idle[group_index*SLOTS+slot_index] &&
                slot_idle[(group_index+1)*SLOTS+slot_index]) begin
              alloc_found = 1'b1;
              alloc_slot  = slot_index[0];
              alloc_base  = group_index[1:0];
              alloc_mask  = 4'b0011 << group_index;
            end
          end
        end
        default: begin
          if (slot_idle[0*SLOTS+slot_index] && slot_idle[1*SLOTS+slot_index] &&
              slot_idle[2*SLOTS+slot_index] && slot_idle[3*SLOTS+slot_index]) begin
            alloc_found = 1'b1;
            alloc_slot  = slot_index[0];
            alloc_base  = 2'd0;
            alloc_mask  = 4'b1111;
          end
        end
      endcase
    end
  end

  wire in_sob = (s_cw_tkind == `HHB_KIND_SOB);
  wire in_eob = (s_cw_tkind == `HHB_KIND_EOB);
  wire in_data = (s_cw_tkind == `HHB_KIND_DATA);
  wire in_first = !loading_reg && in_data;

  reg  in_ready;
  always @(*) begin
    if (loading_reg) begin
      in_ready = 1'b1;
    end else if (in_sob) begin
      in_ready = job_in_valid && job_held_ready && rq_ready;
    end else if (in_eob) begin
      in_ready = rq_ready;
    end else if (in_data) begin
      in_ready = alloc_found && rq_ready;
    end else begin
      in_ready = 1'b1;
    end
  end

  assign s_cw_tready = in_ready && port_open;
  assign s_job_ready = job_in_room && port_open;

  wire in_accept = s_cw_tvalid && s_cw_tready;
  wire accept_sob = in_accept && !loading_reg && in_sob;
  wire accept_eob = in_accept && !loading_reg && in_eob;
  wire accept_first = in_accept && in_first;
  wire accept_beat = in_accept && (loading_reg || in_data);
  wire accept_last = accept_beat && loading_reg && (load_col_reg == LAST_COL[COL_W-1:0]);

  assign job_in_ready = accept_sob;
  assign rq_push = accept_sob || accept_eob || accept_first;

  // a codeword entry carries its allocation in the place of the tag, and the SOB takes
  // its ZSEL from the job register
  always @(*) begin
    if (accept_first) begin
      rq_push_data = {
        {(TAG_W - 7) {1'b0}}, cur_rate_reg, cur_zsel_reg, alloc_base, alloc_slot, RQ_CW
      };
    end else begin
      rq_push_data = {s_cw_tdata[TAG_W-1:0], in_sob ? RQ_SOB : RQ_EOB};
    end
  end

  // iteration limit of 0 runs once, above 32 runs 32
  wire [ITER_W-1:0] job_max_iter = job_in_data[`HHB_DIL_JOB_MAX_ITER];
  wire [ITER_W-1:0] max_iter_clamped = (job_max_iter == {ITER_W{1'b0}}) ? 6'd1 :
      (job_max_iter > ITER_LIMIT) ? ITER_LIMIT : job_max_iter;

  always @(posedge clk) begin
    if (rst) begin
      loading_reg      <= 1'b0;
      load_col_reg     <= {COL_W{1'b0}};
      load_slot_reg    <= 1'b0;
      load_mask_reg    <= {GROUPS{1'b0}};
      load_base_reg    <= 2'd0;
      cur_rate_reg     <= 2'd0;
      cur_zsel_reg     <= 2'd0;
      cur_max_iter_reg <= 6'd1;
      cur_offset_reg   <= {OFFSET_W{1'b0}};
    end else begin
      if (accept_sob) begin
        cur_rate_reg     <= job_in_data[`HHB_DIL_JOB_RATE];
        cur_zsel_reg     <= job_in_data[`HHB_DIL_JOB_ZSEL];
        cur_max_iter_reg <= max_iter_clamped;
        cur_offset_reg   <= job_in_data[`HHB_DIL_JOB_OFFSET];
      end
      if (accept_first) begin
        loading_reg   <= 1'b1;
        load_col_reg  <= {{(COL_W - 1) {1'b0}}, 1'b1};
        load_slot_reg <= alloc_slot;
        load_mask_reg <= alloc_mask;
        load_base_reg <= alloc_base;
      end else if (accept_last) begin
        loading_reg  <= 1'b0;
        load_col_reg <= {COL_W{1'b0}};
      end else if (accept_beat) begin
        load_col_reg <= load_col_reg + 1'b1;
      end
    end
  end

  // posterior write of the accepted beat
  wire [1:0] beat_base = loading_reg ? load_base_reg : alloc_base;
  reg [GROUPS*GROUP_LANES*P_W-1:0] wr_data_reg;
  reg wr_valid_reg;
  reg wr_last_reg;
  reg load_begin_reg;
  reg wr_slot_reg;
  reg [GROUPS-1:0] wr_mask_reg;
  reg [COL_W-1:0] wr_col_reg;

  genvar group;
  genvar lane;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_load
      // the base group of every codeword that reaches this group has no bit outside the
      // group's index, so the difference of the two is a mask and group 0 takes segment 0
      wire [1:0] segment = group[1:0] & ~beat_base;
      for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin : g_lane
        wire [LLR_W-1:0] llr = s_cw_tdata[(segment*GROUP_LANES+lane)*LLR_W+:LLR_W];
        always @(posedge clk) begin
          wr_data_reg[(group*GROUP_LANES+lane)*P_W+:P_W] <= {{(P_W - LLR_W) {llr[LLR_W-1]}}, llr};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg   <= 1'b0;
      wr_last_reg    <= 1'b0;
      load_begin_reg <= 1'b0;
    end else begin
      wr_valid_reg   <= accept_beat;
      wr_last_reg    <= accept_last;
      load_begin_reg <= accept_first;
    end
  end

  // the write fields are taken in every cycle, as the groups use them only with wr_valid_reg
  always @(posedge clk) begin
    wr_slot_reg <= loading_reg ? load_slot_reg : alloc_slot;
    wr_mask_reg <= loading_reg ? load_mask_reg : alloc_mask;
    wr_col_reg  <= loading_reg ? load_col_reg : {COL_W{1'b0}};
  end

  // decoding core
  reg [1:0] ret_state_reg;
  reg [COL_W-1:0] ret_col_reg;
  wire hd_en;
  wire [COL_W-1:0] hd_col;

  // the codeword being retired, kept apart from the queue head to shorten the read path
  reg ret_slot_reg;
  reg [1:0] ret_base_reg;
  reg [1:0] ret_zsel_reg;
  reg [COL_W-1:0] ret_last_col_reg;
  wire ret_free;
  wire [GROUPS-1:0] ret_mask;

  wire [1:0] rq_kind = rq_data[1:0];
  wire [TAG_W-1:0] rq_tag = rq_data[TAG_W+1:2];
  wire rq_slot = rq_data[2];
  wire [1:0] rq_base = rq_data[4:3];
  wire [1:0] rq_zsel = rq_data[6:5];
  wire [1:0] rq_rate = rq_data[8:7];

  // a slot is claimed together with the first column write, one cycle after the first beat,
  // so the group inputs come from flops
  hhb_ldpc_core #(
      .GROUPS     (GROUPS),
      .SLOTS      (SLOTS),
      .GROUP_LANES(GROUP_LANES),
      .P_W        (P_W),
      .COL_W      (COL_W),
      .ITER_W     (ITER_W),
      .OFFSET_W   (OFFSET_W)
  ) u_core (
      .clk          (clk),
      .rst          (rst),
      .load_start   (load_begin_reg),
      .load_mask    (load_mask_reg),
      .load_slot    (load_slot_reg),
      .load_rate    (cur_rate_reg),
      .load_zsel    (cur_zsel_reg),
      .load_max_iter(cur_max_iter_reg),
      .load_offset  (cur_offset_reg),
      .wr_valid     (wr_valid_reg),
      .wr_mask      (wr_mask_reg),
      .wr_slot      (wr_slot_reg),
      .wr_col       (wr_col_reg),
      .wr_data      (wr_data_reg),
      .wr_last      (wr_last_reg),
      .free_start   (ret_free),
      .free_mask    (ret_mask),
      .free_slot    (ret_slot_reg),
      .hd_en        (hd_en),
      .hd_col       (hd_col),
      .hd_data      (hd_data),
      .slot_idle    (slot_idle),
      .slot_done    (slot_done),
      .slot_iter    (slot_iter),
      .slot_pass    (slot_pass)
  );

  hhb_fifo #(
      .WIDTH  (RQ_W),
      .DEPTH  (RQ_DEPTH),
      .LEVEL_W(RQ_LEVEL_W)
  ) u_retire_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rq_push),
      .s_ready(rq_ready),
      .s_data (rq_push_data),
      .m_valid(rq_valid),
      .m_ready(rq_pop),
      .m_data (rq_data),
      .level  (rq_level)
  );

  hhb_ldpc_jobq #(
      .WIDTH      (JOB_KEEP_W),
      .WORD_ADDR_W(JOBQ_WORD_ADDR_W),
      .ADDR_W     (JOBQ_ADDR_W)
  ) u_job_held (
      .clk      (clk),
      .rst      (rst),
      .s_valid  (accept_sob),
      .s_ready  (job_held_ready),
      .s_data   (job_in_data[`HHB_DIL_JOB_ONWARD]),
      .m_valid  (job_held_valid),
      .m_ready  (job_held_pop),
      .m_data   (job_held_data),
      .not_empty(job_held_busy)
  );
  // retirement in load order, an issued beat passes the beat register and the push
  // register, where a column read meets its hard decisions from the group registers
  reg beat_valid_reg;
  reg [DEC_W-1:0] beat_data_reg;
  reg [KIND_W-1:0] beat_kind_reg;
  reg push_valid_reg;
  reg [DEC_W-1:0] push_data_reg;
  reg [KIND_W-1:0] push_kind_reg;
  reg [7:0] fail_reg;
  reg [ITER_W-1:0] iter_max_reg;
  reg [15:0] iter_total_reg;

  // output queue
  wire out_push;
  // verilator lint_off UNUSEDSIGNAL
  // the issue rule keeps room for every push, the checker asserts it
  wire out_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [OUT_W-1:0] out_push_data;
  wire out_valid;
  wire [OUT_W-1:0] out_data;
  wire [OUT_LEVEL_W-1:0] out_level;

  // a beat is issued only when the queue keeps a place for it and the two beats ahead, so
  // the macro read enable never depends on m_dec_tready
  wire [OUT_LEVEL_W:0] out_used = {1'b0, out_level} +
      {{OUT_LEVEL_W{1'b0}}, beat_valid_reg} + {{OUT_LEVEL_W{1'b0}}, push_valid_reg};
  wire out_room = (out_used < OUT_DEPTH[OUT_LEVEL_W:0]);
  wire out_empty = (out_used == {(OUT_LEVEL_W + 1) {1'b0}});

  wire [2:0] head_entry = {rq_base, rq_slot};
  wire head_done = slot_done[head_entry];
  wire [COL_W-1:0] head_last_col = (rq_rate == `HHB_RATE_1_2) ? 5'd11 :
      (rq_rate == `HHB_RATE_2_3) ? 5'd15 : (rq_rate == `HHB_RATE_3_4) ? 5'd17 : 5'd19;

  wire [2:0] ret_entry = {ret_base_reg, ret_slot_reg};
  wire [ITER_W-1:0] head_iter = slot_iter[ret_entry*ITER_W+:ITER_W];
  wire head_pass = slot_pass[ret_entry];

  assign ret_mask = (ret_zsel_reg == `HHB_Z_32) ? (4'b0001 << ret_base_reg) :
      (ret_zsel_reg == `HHB_Z_64) ? (4'b0011 << ret_base_reg) : 4'b1111;

  // hard decisions of the head codeword, lane l of the codeword in bit l
  wire [DEC_W-1:0] head_bits;
  wire [2:0] head_groups = (ret_zsel_reg == `HHB_Z_32) ? 3'd1 :
      (ret_zsel_reg == `HHB_Z_64) ? 3'd2 : 3'd4;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_head
      // only a codeword of base group 0 reaches lane groups 2 and 3, and only base group
      // 0 or 2 lane group 1
      localparam [1:0] BASE_MASK = (group == 0) ? 2'b11 : (group == 1) ? 2'b10 : 2'b00;
      wire [1:0] source_group = (ret_base_reg & BASE_MASK) | group[1:0];
      wire [2:0] source_entry = {source_group, ret_slot_reg};
      assign head_bits[group*GROUP_LANES+:GROUP_LANES] = (group < head_groups) ?
          hd_data[source_entry*GROUP_LANES+:GROUP_LANES] : {GROUP_LANES{1'b0}};
    end
  endgenerate

  wire [1:0] sob_zsel = job_held_data[`HHB_DEC_JOB_ZSEL];
  wire ret_sob = (ret_state_reg == RS_HEAD) && rq_valid && (rq_kind == RQ_SOB) && out_room &&
      job_held_valid;
  wire ret_eob = (ret_state_reg == RS_HEAD) && rq_valid && (rq_kind == RQ_EOB) && out_room;
  wire ret_start = (ret_state_reg == RS_HEAD) && rq_valid && (rq_kind == RQ_CW) && head_done;
  wire ret_data = (ret_state_reg == RS_DATA) && out_room;
  wire ret_last = (ret_col_reg == ret_last_col_reg);

  // one read per issued column, the data enter the output queue two cycles later
  assign hd_en  = ret_data;
  assign hd_col = ret_col_reg;
  wire ret_cwe = (ret_state_reg == RS_CWE) && out_room;
  wire job_offer = (ret_state_reg == RS_JOB) && out_empty;
  assign job_held_pop = job_offer && m_job_ready && !rst_in;

  assign ret_free = ret_cwe;

  always @(posedge clk) begin
    if (ret_start) begin
      ret_slot_reg     <= rq_slot;
      ret_base_reg     <= rq_base;
      ret_zsel_reg     <= rq_zsel;
      ret_last_col_reg <= head_last_col;
    end
  end
  assign rq_pop = ret_sob || ret_eob || ret_cwe;

  // m_job_valid and m_dec_tvalid follow these registers, so they are cleared from the first
  // reset cycle
  always @(posedge clk) begin
    if (valid_rst) begin
      ret_state_reg  <= RS_HEAD;
      ret_col_reg    <= {COL_W{1'b0}};
      beat_valid_reg <= 1'b0;
      beat_kind_reg  <= `HHB_KIND_DATA;
      push_valid_reg <= 1'b0;
      push_kind_reg  <= `HHB_KIND_DATA;
    end else begin
      beat_valid_reg <= ret_sob || ret_eob || ret_data || ret_cwe;
      push_valid_reg <= beat_valid_reg;
      push_kind_reg  <= beat_kind_reg;
      case (ret_state_reg)
        RS_HEAD: begin
          if (ret_sob) begin
            beat_kind_reg <= `HHB_KIND_SOB;
          end else if (ret_eob) begin
            beat_kind_reg <= `HHB_KIND_EOB;
            ret_state_reg <= RS_JOB;
          end else if (ret_start) begin
            ret_col_reg   <= {COL_W{1'b0}};
            ret_state_reg <= RS_DATA;
          end
        end
        RS_DATA: begin
          if (ret_data) begin
            beat_kind_reg <= `HHB_KIND_DATA;
            ret_col_reg   <= ret_col_reg + 1'b1;
            if (ret_last) begin
              ret_state_reg <= RS_CWE;
            end
          end
        end
        RS_CWE: begin
          if (ret_cwe) begin
            beat_kind_reg <= `HHB_KIND_CWE;
            ret_state_reg <= RS_HEAD;
          end
        end
        default: begin
          if (job_held_pop) begin
            ret_state_reg <= RS_HEAD;
          end
        end
      endcase
    end
  end

  // beat contents and burst results, every burst's SOB clears the results before use
  always @(posedge clk) begin
    if (ret_sob) begin
      beat_data_reg  <= {{(DEC_W - TAG_W - 2) {1'b0}}, sob_zsel, rq_tag};
      fail_reg       <= 8'd0;
      iter_max_reg   <= {ITER_W{1'b0}};
      iter_total_reg <= 16'd0;
    end
    if (ret_eob) begin
      beat_data_reg <= {{(DEC_W - TAG_W) {1'b0}}, rq_tag};
    end
    if (ret_cwe) begin
      beat_data_reg <= {{(DEC_W - 9) {1'b0}}, head_pass, 2'b00, head_iter};
      if (!head_pass && (fail_reg != 8'hff)) begin
        fail_reg <= fail_reg + 1'b1;
      end
      if (head_iter > iter_max_reg) begin
        iter_max_reg <= head_iter;
      end
      iter_total_reg <= ({10'd0, head_iter} > (16'hffff - iter_total_reg)) ? 16'hffff :
          iter_total_reg + {10'd0, head_iter};
    end
  end

  always @(posedge clk) begin
    push_data_reg <= beat_data_reg;
  end

  assign out_push = push_valid_reg;
  assign out_push_data = {
    push_kind_reg, (push_kind_reg == `HHB_KIND_DATA) ? head_bits : push_data_reg
  };

  hhb_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .LEVEL_W(OUT_LEVEL_W)
  ) u_out (
      .clk    (clk),
      .rst    (valid_rst),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data (out_push_data),
      .m_valid(out_valid),
      .m_ready(m_dec_tready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign m_dec_tvalid = out_valid;
  assign m_dec_tdata  = out_data[DEC_W-1:0];
  assign m_dec_tkind  = out_data[OUT_W-1:DEC_W];

  // job with the decoding results
  reg [`HHB_DEC_JOB_W-1:0] job_result;
  always @(*) begin
    job_result = {{(`HHB_DEC_JOB_W - JOB_KEEP_W) {1'b0}}, job_held_data};
    job_result[`HHB_DEC_JOB_CW_FAIL] = fail_reg;
    job_result[`HHB_DEC_JOB_ITER_MAX] = iter_max_reg;
    job_result[`HHB_DEC_JOB_ITER_TOTAL] = iter_total_reg;
  end

  assign m_job_valid = job_offer;
  assign m_job_data = job_result;

  assign busy = (job_in_level != 2'd0) || job_held_busy ||
      (rq_level != {RQ_LEVEL_W{1'b0}}) || loading_reg || wr_valid_reg || !out_empty ||
      !(&slot_idle);

endmodule
