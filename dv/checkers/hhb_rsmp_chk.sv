`include "hhb_defs.vh"

module hhb_rsmp_chk (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic unit_rst,
    input logic s_smp_tvalid,
    input logic s_smp_sob,
    input logic s_smp_eob,
    input logic s_job_valid,
    input logic s_job_ready,
    input logic job_take,
    // only a few job fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`HHB_CTL_JOB_W-1:0] s_job_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`HHB_RSMP_JOB_W-1:0] m_job_data,
    input logic m_smp_tvalid,
    input logic [31:0] m_smp_tdata,
    input logic [`HHB_KIND_W-1:0] m_smp_tkind,
    input logic busy,
    input logic token_valid,
    input logic main_valid,
    input logic pair_valid,
    input logic data_push,
    input logic data_room,
    input logic shadow_push,
    input logic shadow_room,
    input logic [7:0] data_level,
    input logic [3:0] shadow_level,
    input logic cfg_push,
    input logic cfg_room,
    input logic [2:0] cfg_level,
    input logic job_held,
    input logic [2:0] passed_count,
    input logic [2:0] seq_state,
    input logic token_now,
    input logic [2:0] head_token,
    input logic flush_step,
    input logic shadow_step,
    input logic active
);

  localparam logic [2:0] SEQ_IDLE = 3'd0;
  localparam logic [2:0] SEQ_SOB = 3'd1;
  localparam logic [2:0] TOKEN_START = 3'd1;
  localparam logic [2:0] TOKEN_EMPTY = 3'd4;

  // the unit's registers leave reset one cycle after the inputs
  logic input_rst;
  logic rst;
  assign input_rst = !rst_n || soft_rst;
  assign rst = input_rst || unit_rst;

  // no job taken while either reset is asserted, nor in the cycle after, and
  // the valids and the ready that is announced a cycle ahead are low from the
  // second reset cycle to the first cycle after it
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !job_take);
  a_valid_in_reset :
  assert property (@(posedge clk) input_rst |=> !m_job_valid && !m_smp_tvalid);
  a_ready_low_after_reset :
  assert property (@(posedge clk) input_rst |=> !s_job_ready);
  a_idle_after_reset :
  assert property (@(posedge clk) unit_rst |-> !busy);
  a_take_needs_ready :
  assert property (@(posedge clk) disable iff (rst) job_take |-> s_job_valid && $past(
      s_job_ready && m_job_ready
  ));
  a_offer_spacing :
  assert property (@(posedge clk) disable iff (rst) s_job_valid |=> !s_job_valid [* 2]);

  // job handshakes
  a_job_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_job_valid && !m_job_ready |=> m_job_valid && $stable(
      m_job_data
  ));
  a_sob_with_job :
  assert property (@(posedge clk) disable iff (rst) s_smp_sob |-> s_smp_tvalid && job_take);
  a_late_flag :
  assert property (@(posedge clk) disable iff (rst)
      job_take |-> s_smp_sob != s_job_data[`HHB_CTL_JOB_LATE]);
  a_ratio_legal :
  assert property (@(posedge clk) disable iff (rst)
      job_take && s_smp_sob |->
      s_job_data[`HHB_CTL_JOB_CIC_R] >= 5'd1 && s_job_data[`HHB_CTL_JOB_CIC_R] <= 5'd16 &&
      s_job_data[`HHB_CTL_JOB_HB] != 2'd3 &&
      (s_job_data[`HHB_CTL_JOB_CIC_R] != 5'd1 || s_job_data[`HHB_CTL_JOB_HB] != 2'd0));
  a_sob_not_in_flush :
  assert property (@(posedge clk) disable iff (rst) s_smp_sob |-> !flush_step);
  a_switch_needs_shadow :
  assert property (@(posedge clk) disable iff (rst) s_smp_sob && active |-> !shadow_step);
  a_one_job_held :
  assert property (@(posedge clk) disable iff (rst) job_take |-> !job_held);
  a_passed_bounded :
  assert property (@(posedge clk) disable iff (rst) passed_count <= cfg_level);
  a_bursts_bounded :
  assert property (@(posedge clk) disable iff (rst) cfg_level <= 3'd4);
  a_cfg_no_overflow :
  assert property (@(posedge clk) disable iff (rst) cfg_push |-> cfg_room);

  // jobs leave in the order they came, and each SOB follows the transfer of
  // its own job
  localparam int TAGS = 8;

  logic [15:0] taken_tag[TAGS];
  logic [15:0] passed_tag[TAGS];
  logic [3:0] taken_head;
  logic [3:0] taken_tail;
  logic [3:0] passed_head;
  logic [3:0] passed_tail;
  logic job_in;
  logic job_out;
  logic sob_out;
  logic [3:0] taken_count;
  logic [3:0] passed_tags;

  assign job_in = job_take;
  assign job_out = m_job_valid && m_job_ready;
  assign sob_out = m_smp_tvalid && m_smp_tkind == `HHB_KIND_SOB;
  assign taken_count = taken_tail - taken_head;
  assign passed_tags = passed_tail - passed_head;

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_head  <= 4'd0;
      taken_tail  <= 4'd0;
      passed_head <= 4'd0;
      passed_tail <= 4'd0;
    end else begin
      if (job_in) begin
        taken_tag[taken_tail[2:0]] <= s_job_data[`HHB_CTL_JOB_TAG];
        taken_tail <= taken_tail + 4'd1;
      end
      if (job_out) begin
        taken_head <= taken_head + 4'd1;
        passed_tag[passed_tail[2:0]] <= m_job_data[`HHB_RSMP_JOB_TAG];
        passed_tail <= passed_tail + 4'd1;
      end
      if (sob_out) begin
        passed_head <= passed_head + 4'd1;
      end
    end
  end

  a_job_out_taken :
  assert property (@(posedge clk) disable iff (rst)
      job_out |-> taken_count != 4'd0 && m_job_data[`HHB_RSMP_JOB_TAG] == taken_tag[taken_head[2:0]]);
  a_sob_after_job :
  assert property (@(posedge clk) disable iff (rst)
      sob_out |-> passed_tags != 4'd0 && m_smp_tdata[15:0] == passed_tag[passed_head[2:0]]);
  a_tags_bounded :
  assert property (@(posedge clk) disable iff (rst) taken_count <= 4'd1 && passed_tags <= 4'd4);
  a_idle_settled :
  assert property (@(posedge clk) disable iff (rst)
      !busy |-> taken_count == 4'd0 && passed_tags == 4'd0);

  // queues
  a_producers_exclusive :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {token_valid, main_valid, pair_valid}
  ));
  a_data_no_overflow :
  assert property (@(posedge clk) disable iff (rst) data_push |-> data_room);
  a_shadow_no_overflow :
  assert property (@(posedge clk) disable iff (rst) shadow_push |-> shadow_room);
  a_data_level :
  assert property (@(posedge clk) disable iff (rst) data_level <= 8'd128);
  a_shadow_level :
  assert property (@(posedge clk) disable iff (rst) shadow_level <= 4'd8);

  // a burst starts only from idle, and only a start or an empty burst does
  a_token_place :
  assert property (@(posedge clk) disable iff (rst)
      token_now |-> (seq_state == SEQ_IDLE) == (head_token == TOKEN_START || head_token == TOKEN_EMPTY));

  // output markers alternate and carry the tag of their burst
  logic in_burst;
  logic [15:0] open_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_burst <= 1'b0;
      open_tag <= 16'd0;
    end else if (m_smp_tvalid && m_smp_tkind == `HHB_KIND_SOB) begin
      in_burst <= 1'b1;
      open_tag <= m_smp_tdata[15:0];
    end else if (m_smp_tvalid && m_smp_tkind == `HHB_KIND_EOB) begin
      in_burst <= 1'b0;
    end
  end

  a_kind_legal :
  assert property (@(posedge clk) disable iff (rst)
      m_smp_tvalid |-> m_smp_tkind inside {`HHB_KIND_DATA, `HHB_KIND_SOB, `HHB_KIND_EOB});
  a_sob_outside :
  assert property (@(posedge clk) disable iff (rst)
      m_smp_tvalid && m_smp_tkind == `HHB_KIND_SOB |-> !in_burst);
  a_data_inside :
  assert property (@(posedge clk) disable iff (rst)
      m_smp_tvalid && m_smp_tkind == `HHB_KIND_DATA |-> in_burst);
  a_eob_inside :
  assert property (@(posedge clk) disable iff (rst)
      m_smp_tvalid && m_smp_tkind == `HHB_KIND_EOB |-> in_burst && m_smp_tdata[15:0] == open_tag);
  a_marker_upper_zero :
  assert property (@(posedge clk) disable iff (rst)
      m_smp_tvalid && m_smp_tkind != `HHB_KIND_DATA |-> m_smp_tdata[31:16] == 16'd0);
  a_busy_with_beats :
  assert property (@(posedge clk) disable iff (rst) m_smp_tvalid || m_job_valid |-> busy);

  c_switch :
  cover property (@(posedge clk) disable iff (rst) s_smp_sob && s_smp_eob);
  c_late :
  cover property (@(posedge clk) disable iff (rst) job_take && !s_smp_sob);
  c_flush_in_place :
  cover property (@(posedge clk) disable iff (rst) flush_step);
  c_job_held :
  cover property (@(posedge clk) disable iff (rst) m_job_valid && !m_job_ready);
  c_sob_waits :
  cover property (@(posedge clk) disable iff (rst) seq_state == SEQ_SOB && passed_count == 3'd0);

endmodule

bind hhb_rsmp hhb_rsmp_chk u_hhb_rsmp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_rst    (soft_rst),
    .unit_rst    (rst),
    .s_smp_tvalid(s_smp_tvalid),
    .s_smp_sob   (s_smp_sob),
    .s_smp_eob   (s_smp_eob),
    .s_job_valid (s_job_valid),
    .s_job_ready (s_job_ready),
    .job_take    (job_take),
    .s_job_data  (s_job_data),
    .m_job_valid (m_job_valid),
    .m_job_ready (m_job_ready),
    .m_job_data  (m_job_data),
    .m_smp_tvalid(m_smp_tvalid),
    .m_smp_tdata (m_smp_tdata),
    .m_smp_tkind (m_smp_tkind),
    .busy        (busy),
    .token_valid (token_valid_reg),
    .main_valid  (main_valid),
    .pair_valid  (pair_valid_reg),
    .data_push   (data_push),
    .data_room   (data_room),
    .shadow_push (shadow_valid),
    .shadow_room (shadow_room),
    .data_level  (data_level),
    .shadow_level(shadow_level),
    .cfg_push    (job_take),
    .cfg_room    (cfg_room),
    .cfg_level   (cfg_level),
    .job_held    (job_valid_reg),
    .passed_count(passed_reg),
    .seq_state   (seq_reg),
    .token_now   (token_now),
    .head_token  (head_token),
    .flush_step  (flush_step),
    .shadow_step (shadow_step),
    .active      (active_reg)
);
