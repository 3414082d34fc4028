`include "hhb_defs.vh"

module hhb_acq_chk #(
    parameter int ESTIMATE_LIMIT = 300,
    parameter int SYM_DEPTH = 512
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic unit_rst,
    input logic s_mf_tvalid,
    input logic s_mf_tready,
    input logic [`HHB_IQ_W-1:0] s_mf_tdata,
    input logic [`HHB_KIND_W-1:0] s_mf_tkind,
    input logic s_job_valid,
    input logic s_job_ready,
    input logic [`HHB_TIM_JOB_W-1:0] s_job_data,
    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`HHB_ACQ_JOB_W-1:0] m_job_data,
    input logic m_uw_valid,
    input logic m_uw_ready,
    input logic m_uw_found,
    input logic [15:0] m_uw_pos,
    input logic [15:0] m_uw_frac,
    input logic m_sym_tvalid,
    input logic m_sym_tready,
    input logic [`HHB_IQ_W-1:0] m_sym_tdata,
    input logic [`HHB_KIND_W-1:0] m_sym_tkind,
    input logic busy,
    input logic burst_start,
    input logic estimate_start,
    input logic word_sample,
    input logic est_done,
    input logic [`HHB_TAG_W-1:0] job_tag_reg,
    input logic job_valid_reg,
    input logic fifo_s_valid,
    input logic fifo_s_ready,
    input logic fifo_inflight,
    input logic fifo_ahead_ready,
    input logic [9:0] fifo_stored
);

  // the unit's registers leave reset one cycle after the inputs
  logic rst;
  assign rst = !rst_n || soft_rst || unit_rst;

  // readies low while either reset is asserted and in the cycle after, valids
  // from the second reset cycle to the cycle after
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_mf_tready && !s_job_ready);
  a_valid_in_reset :
  assert property (@(posedge clk)
      !rst_n || soft_rst |=> !m_job_valid && !m_uw_valid && !m_sym_tvalid);
  a_idle_after_reset :
  assert property (@(posedge clk) unit_rst |-> !busy);

  // handshakes hold until accepted
  property p_held(valid, ready, data);
    @(posedge clk) disable iff (rst) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_sym_hold :
  assert property (p_held(m_sym_tvalid, m_sym_tready, {m_sym_tdata, m_sym_tkind}));
  a_job_hold :
  assert property (p_held(m_job_valid, m_job_ready, m_job_data));
  a_uw_hold :
  assert property (p_held(m_uw_valid, m_uw_ready, {m_uw_found, m_uw_pos, m_uw_frac}));
  a_mf_in_hold :
  assert property (p_held(s_mf_tvalid, s_mf_tready, {s_mf_tdata, s_mf_tkind}));
  a_job_in_hold :
  assert property (p_held(s_job_valid, s_job_ready, s_job_data));

  // symbol stream kinds and markers
  a_sym_kind :
  assert property (@(posedge clk) disable iff (rst)
      m_sym_tvalid |-> m_sym_tkind inside {`HHB_KIND_DATA, `HHB_KIND_SOB, `HHB_KIND_EOB});
  a_sym_marker :
  assert property (@(posedge clk) disable iff (rst)
      m_sym_tvalid && m_sym_tkind != `HHB_KIND_DATA |-> m_sym_tdata[31:16] == 16'd0);

  // burst framing on the symbol stream, with the job passed ahead of its SOB
  logic out_open;
  logic job_ahead;
  logic [`HHB_TAG_W-1:0] job_tag;
  logic sym_take;
  assign sym_take = m_sym_tvalid && m_sym_tready;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_open  <= 1'b0;
      job_ahead <= 1'b0;
      job_tag   <= '0;
    end else begin
      if (m_job_valid && m_job_ready) begin
        job_ahead <= 1'b1;
        job_tag   <= m_job_data[`HHB_ACQ_JOB_TAG];
      end
      if (sym_take && m_sym_tkind == `HHB_KIND_SOB) begin
        out_open  <= 1'b1;
        job_ahead <= 1'b0;
      end
      if (sym_take && m_sym_tkind == `HHB_KIND_EOB) begin
        out_open <= 1'b0;
      end
    end
  end

  a_sob_closed :
  assert property (@(posedge clk) disable iff (rst)
      m_sym_tvalid && m_sym_tkind == `HHB_KIND_SOB |-> !out_open && job_ahead);
  a_sob_tag :
  assert property (@(posedge clk) disable iff (rst)
      m_sym_tvalid && m_sym_tkind != `HHB_KIND_DATA |-> m_sym_tdata[15:0] == job_tag);
  a_body_open :
  assert property (@(posedge clk) disable iff (rst)
      m_sym_tvalid && m_sym_tkind != `HHB_KIND_SOB |-> out_open);
  a_one_job_per_burst :
  assert property (@(posedge clk) disable iff (rst) m_job_valid |-> !job_ahead && !out_open);

  // input framing
  a_sob_matches_job :
  assert property (@(posedge clk) disable iff (rst)
      burst_start |-> job_valid_reg && s_mf_tdata[15:0] == job_tag_reg);

  logic mf_take;
  logic uw_take;
  assign mf_take = s_mf_tvalid && s_mf_tready;
  assign uw_take = m_uw_valid && m_uw_ready;

  logic [1:0] answers;
  logic found_seen;
  logic in_open;
  logic sample_seen;
  logic eop_seen;
  logic sor_seen;
  always_ff @(posedge clk) begin
    if (rst || burst_start) begin
      answers     <= '0;
      found_seen  <= 1'b0;
      in_open     <= burst_start && !rst;
      sample_seen <= 1'b0;
      eop_seen    <= 1'b0;
      sor_seen    <= 1'b0;
    end else begin
      if (uw_take) begin
        answers    <= answers + 2'd1;
        found_seen <= m_uw_found;
      end
      if (mf_take && in_open && !sor_seen && s_mf_tkind == `HHB_KIND_DATA) begin
        sample_seen <= 1'b1;
      end
      if (mf_take && s_mf_tkind == `HHB_KIND_EOP) begin
        eop_seen <= 1'b1;
      end
      if (mf_take && s_mf_tkind == `HHB_KIND_SOR) begin
        sor_seen <= 1'b1;
      end
      if (mf_take && s_mf_tkind == `HHB_KIND_EOB) begin
        in_open <= 1'b0;
      end
    end
  end

  a_one_answer :
  assert property (@(posedge clk) disable iff (rst) m_uw_valid |-> answers == 2'd0);
  a_sor_after_found :
  assert property (@(posedge clk) disable iff (rst)
      mf_take && s_mf_tkind == `HHB_KIND_SOR |-> found_seen);

  // end of pass 1: one EOP at most, only before any answer and never in pass 2
  a_eop_in_pass1 :
  assert property (@(posedge clk) disable iff (rst)
      mf_take && s_mf_tkind == `HHB_KIND_EOP |-> in_open && !sor_seen && !eop_seen);
  a_eop_unanswered :
  assert property (@(posedge clk) disable iff (rst)
      mf_take && s_mf_tkind == `HHB_KIND_EOP |-> answers == 2'd0);
  a_eop_holds_input :
  assert property (@(posedge clk) disable iff (rst) eop_seen && answers == 2'd0 |-> !s_mf_tready);

  // the answer is due at the EOP, and a non-empty burst never ends before it
  a_eob_after_answer :
  assert property (@(posedge clk) disable iff (rst)
      mf_take && s_mf_tkind == `HHB_KIND_EOB && in_open && sample_seen |->
      answers != 2'd0 || uw_take);

  // symbol FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) int'(fifo_stored) <= SYM_DEPTH);
  a_fifo_write_room :
  assert property (@(posedge clk) disable iff (rst)
      fifo_s_valid && s_mf_tvalid && s_mf_tready && s_mf_tkind != `HHB_KIND_SOR |->
      fifo_s_ready);
  a_read_ahead_room :
  assert property (@(posedge clk) disable iff (rst) fifo_inflight |-> fifo_ahead_ready);

  // estimation bound
  int   estimate_age;
  logic estimating;
  always_ff @(posedge clk) begin
    if (rst || burst_start) begin
      estimating   <= 1'b0;
      estimate_age <= 0;
    end else if (estimate_start) begin
      estimating   <= 1'b1;
      estimate_age <= 0;
    end else if (estimating && est_done) begin
      estimating <= 1'b0;
    end else if (estimating) begin
      estimate_age <= estimate_age + 1;
    end
  end

  a_estimate_bound :
  assert property (@(posedge clk) disable iff (rst) estimating |-> estimate_age < ESTIMATE_LIMIT);

  // the estimator's shared multipliers need a free clock after every unique-word symbol
  a_word_spacing :
  assert property (@(posedge clk) disable iff (rst) word_sample |=> !word_sample);

  // idle means nothing held
  a_idle_empty :
  assert property (@(posedge clk) disable iff (rst)
      !busy |-> !job_valid_reg && !m_job_valid && !m_sym_tvalid && !m_uw_valid);

  c_found :
  cover property (@(posedge clk) disable iff (rst) m_uw_valid && m_uw_ready && m_uw_found);
  c_not_found :
  cover property (@(posedge clk) disable iff (rst) m_uw_valid && m_uw_ready && !m_uw_found);
  c_eop_not_found :
  cover property (@(posedge clk) disable iff (rst) eop_seen && uw_take && !m_uw_found);
  c_eop_found :
  cover property (@(posedge clk) disable iff (rst) eop_seen && uw_take && m_uw_found);
  c_eop_answer_held :
  cover property (@(posedge clk) disable iff (rst) eop_seen && m_uw_valid && !m_uw_ready);
  c_fifo_full :
  cover property (@(posedge clk) disable iff (rst) int'(fifo_stored) == SYM_DEPTH);

endmodule

bind hhb_acq hhb_acq_chk u_hhb_acq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .soft_rst        (soft_rst),
    .unit_rst        (rst),
    .s_mf_tvalid     (s_mf_tvalid),
    .s_mf_tready     (s_mf_tready),
    .s_mf_tdata      (s_mf_tdata),
    .s_mf_tkind      (s_mf_tkind),
    .s_job_valid     (s_job_valid),
    .s_job_ready     (s_job_ready),
    .s_job_data      (s_job_data),
    .m_job_valid     (m_job_valid),
    .m_job_ready     (m_job_ready),
    .m_job_data      (m_job_data),
    .m_uw_valid      (m_uw_valid),
    .m_uw_ready      (m_uw_ready),
    .m_uw_found      (m_uw_found),
    .m_uw_pos        (m_uw_pos),
    .m_uw_frac       (m_uw_frac),
    .m_sym_tvalid    (m_sym_tvalid),
    .m_sym_tready    (m_sym_tready),
    .m_sym_tdata     (m_sym_tdata),
    .m_sym_tkind     (m_sym_tkind),
    .busy            (busy),
    .burst_start     (burst_start),
    .estimate_start  (estimate_start),
    .word_sample     (word_sample),
    .est_done        (est_done),
    .job_tag_reg     (job_reg[`HHB_ACQ_JOB_TAG]),
    .job_valid_reg   (job_valid_reg),
    .fifo_s_valid    (fifo_s_valid),
    .fifo_s_ready    (fifo_s_ready),
    .fifo_inflight   (u_sym_fifo.inflight_reg),
    .fifo_ahead_ready(u_sym_fifo.ahead_ready),
    .fifo_stored     (u_sym_fifo.stored_reg)
);
