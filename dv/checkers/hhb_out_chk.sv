`include "hhb_defs.vh"

module hhb_out_chk #(
    parameter int BUILD = `HHB_BUILD_HUB
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic s_dec_tready,
    input logic s_cw_tready,
    input logic s_job_valid,
    input logic s_job_ready,
    input logic [`HHB_DEC_JOB_W-1:0] s_job_data,
    input logic s_tres_valid,
    input logic s_tres_ready,
    input logic [16:0] s_tres_data,
    input logic s_kres_valid,
    input logic s_kres_ready,
    input logic [16:0] s_kres_data,
    input logic tres_valid,
    input logic [16:0] tres_data,
    input logic kres_valid,
    input logic [16:0] kres_data,
    input logic result_pop,
    input logic [31:0] m_axis_tdata,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic [16:0] m_axis_tuser,
    input logic status_valid,
    input logic [3:0] status_flags,
    input logic busy
);

  localparam int STATUS_WORDS = `HHB_STATUS_WORDS;
  localparam int ABORT_BIT = `HHB_ST0_ABORT;
  localparam int TRUNC_BIT = `HHB_ST0_TRUNC;
  localparam int OVF_BIT = `HHB_ST0_OVF;
  localparam int RES_DEPTH = 16;
  localparam int RES_FLAG = 16;

  logic beat;
  assign beat = m_axis_tvalid && m_axis_tready;

  // AXI4-Stream master rules
  a_quiet_after_reset : assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid);
  a_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tuser) && $stable(m_axis_tlast));
  a_last_is_status :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tlast |-> m_axis_tuser[16]);
  a_status_valid :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid == (beat && m_axis_tlast));
  a_busy_when_offering :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> busy);

  // the input of the other build is never stalled
  logic other_ready;
  assign other_ready = (BUILD == `HHB_BUILD_HUB) ? s_cw_tready : s_dec_tready;
  a_other_ready : assert property (@(posedge clk) disable iff (!rst_n) other_ready);

  // status records: six words, TLAST on the last only, one tag throughout
  logic [2:0] status_index_reg;
  logic [15:0] status_tag_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_index_reg <= '0;
      status_tag_reg   <= '0;
    end else if (beat && m_axis_tuser[16]) begin
      status_index_reg <= m_axis_tlast ? 3'd0 : status_index_reg + 3'd1;
      if (status_index_reg == 3'd0) begin
        status_tag_reg <= m_axis_tuser[15:0];
      end
    end
  end
  a_last_on_word_five :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] |-> m_axis_tlast == (status_index_reg == 3'(STATUS_WORDS - 1)));
  a_record_not_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && status_index_reg != 3'd0 |-> m_axis_tuser[16] && m_axis_tuser[15:0] == status_tag_reg);
  a_word0_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] && status_index_reg == 3'd0 |-> m_axis_tdata[15:0] == m_axis_tuser[15:0]);

  // status records begun and sent, kept across the soft reset
  int tres_pops;
  int kres_pops;
  int full_records;
  logic full_word0;
  assign full_word0 = beat && m_axis_tuser[16] && status_index_reg == 3'd0 &&
      !m_axis_tdata[ABORT_BIT];

  // one status record per job taken, apart from records closed by the soft reset. A record
  // begun before a soft reset can leave after it, so the soft reset keeps the records popped
  // for and not yet sent in the count.
  int jobs_taken;
  int records_sent;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_taken   <= 0;
      records_sent <= 0;
    end else if (soft_rst) begin
      jobs_taken   <= 0;
      records_sent <= full_records + int'(full_word0) - tres_pops;
    end else begin
      if (s_job_valid && s_job_ready) begin
        jobs_taken <= jobs_taken + 1;
      end
      if (full_word0) begin
        records_sent <= records_sent + 1;
      end
    end
  end
  a_record_has_job :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) records_sent <= jobs_taken);
  a_one_job_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) jobs_taken <= records_sent + 1);

  // job and result ports: held until ready, stable, never pushed past the depth
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      s_job_valid && !s_job_ready |=> s_job_valid && $stable(s_job_data));
  a_tres_hold :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      s_tres_valid && !s_tres_ready |=> s_tres_valid && $stable(s_tres_data));
  a_kres_hold :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      s_kres_valid && !s_kres_ready |=> s_kres_valid && $stable(s_kres_data));

  logic tres_push;
  logic kres_push;
  logic tres_pop;
  logic kres_pop;
  assign tres_push = s_tres_valid && s_tres_ready;
  assign kres_push = s_kres_valid && s_kres_ready;
  assign tres_pop  = result_pop && tres_valid;
  assign kres_pop  = result_pop && kres_valid;

  int tres_count;
  int kres_count;
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      tres_count <= 0;
      kres_count <= 0;
    end else begin
      tres_count <= tres_count + int'(tres_push) - int'(tres_pop);
      kres_count <= kres_count + int'(kres_push) - int'(kres_pop);
    end
  end
  a_tres_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) tres_push |-> tres_count < RES_DEPTH);
  a_kres_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) kres_push |-> kres_count < RES_DEPTH);
  a_tres_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) tres_valid == (tres_count != 0));
  a_kres_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) kres_valid == (kres_count != 0));
  a_pop_together :
  assert property (@(posedge clk) disable iff (!rst_n) result_pop |-> tres_valid && kres_valid && !soft_rst);

  // exactly one pop of each FIFO per status record without ABORT. A record
  // begun before a soft reset still leaves afterwards, so these counts are
  // kept across the soft reset.
  logic [16:0] tres_used_reg;
  logic [16:0] kres_used_reg;
  logic record_abort_reg;
  logic [3:0] record_flags_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tres_pops        <= 0;
      kres_pops        <= 0;
      full_records     <= 0;
      tres_used_reg    <= '0;
      kres_used_reg    <= '0;
      record_abort_reg <= 1'b0;
      record_flags_reg <= '0;
    end else begin
      if (tres_pop) begin
        tres_pops     <= tres_pops + 1;
        tres_used_reg <= tres_data;
      end
      if (kres_pop) begin
        kres_pops     <= kres_pops + 1;
        kres_used_reg <= kres_data;
      end
      if (beat && m_axis_tuser[16] && status_index_reg == 3'd0) begin
        record_abort_reg <= m_axis_tdata[ABORT_BIT];
        record_flags_reg <= m_axis_tdata[OVF_BIT:16];
        if (!m_axis_tdata[ABORT_BIT]) begin
          full_records <= full_records + 1;
        end
      end
    end
  end
  a_tres_pop_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) full_records <= tres_pops && tres_pops <= full_records + 1);
  a_kres_pop_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) full_records <= kres_pops && kres_pops <= full_records + 1);

  // the status carries the records popped for it
  logic word0_beat;
  logic full_word0_beat;
  assign word0_beat = beat && m_axis_tuser[16] && status_index_reg == 3'd0;
  assign full_word0_beat = word0_beat && !m_axis_tdata[ABORT_BIT];
  a_trunc_from_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_word0_beat |-> m_axis_tdata[TRUNC_BIT] == kres_used_reg[RES_FLAG]);
  a_ovf_from_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_word0_beat && tres_used_reg[RES_FLAG] |-> m_axis_tdata[OVF_BIT]);
  a_abort_flags_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      word0_beat && m_axis_tdata[ABORT_BIT] |-> m_axis_tdata[OVF_BIT:16] == 4'd0);
  a_tracked_frequency :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] && status_index_reg == 3'd2 && !record_abort_reg |->
      m_axis_tdata[31:16] == kres_used_reg[RES_FLAG-1:0]);
  a_timing_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] && status_index_reg == 3'd3 && !record_abort_reg |->
      m_axis_tdata[15:0] == tres_used_reg[RES_FLAG-1:0]);
  a_event_flags :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid |-> status_flags == record_flags_reg);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] && status_index_reg == 3'd0 && m_axis_tdata[ABORT_BIT]);
  c_stall : cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_back_to_back_status : cover property (@(posedge clk) disable iff (!rst_n) status_valid ##1 status_valid);
  c_tres_full : cover property (@(posedge clk) disable iff (!rst_n) s_tres_valid && !s_tres_ready);
  c_kres_full : cover property (@(posedge clk) disable iff (!rst_n) s_kres_valid && !s_kres_ready);
  c_wait_for_record : cover property (@(posedge clk) disable iff (!rst_n) !tres_valid ##1 result_pop);

endmodule

bind hhb_out hhb_out_chk #(
    .BUILD(BUILD)
) u_hhb_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .soft_rst     (soft_rst),
    .s_dec_tready (s_dec_tready),
    .s_cw_tready  (s_cw_tready),
    .s_job_valid  (s_job_valid),
    .s_job_ready  (s_job_ready),
    .s_job_data   (s_job_data),
    .s_tres_valid (s_tres_valid),
    .s_tres_ready (s_tres_ready),
    .s_tres_data  (s_tres_data),
    .s_kres_valid (s_kres_valid),
    .s_kres_ready (s_kres_ready),
    .s_kres_data  (s_kres_data),
    .tres_valid   (tres_valid),
    .tres_data    (tres_data),
    .kres_valid   (kres_valid),
    .kres_data    (kres_data),
    .result_pop   (result_pop),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .status_valid (status_valid),
    .status_flags (status_flags),
    .busy         (busy)
);
