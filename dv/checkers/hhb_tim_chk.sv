module hhb_tim_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  soft_rst,
    input logic                  unit_rst,
    input logic                  s_smp_tvalid,
    input logic [           2:0] s_smp_tkind,
    input logic                  s_job_valid,
    input logic                  s_job_ready,
    input logic [`HHB_RSMP_JOB_W-1:0] s_job_data,
    input logic                  m_job_valid,
    input logic                  m_job_ready,
    input logic [`HHB_TIM_JOB_W-1:0] m_job_data,
    input logic                  m_mf_tvalid,
    input logic                  m_mf_tready,
    input logic [          31:0] m_mf_tdata,
    input logic [           2:0] m_mf_tkind,
    input logic                  m_res_valid,
    input logic                  m_res_ready,
    input logic [          16:0] m_res_data,
    input logic                  s_uw_valid,
    input logic                  s_uw_ready,
    input logic                  s_uw_found,
    input logic [          15:0] s_uw_pos,
    input logic [          15:0] s_uw_frac,
    input logic                  busy,
    input logic                  mark_in_ready,
    input logic [          10:0] held,
    input logic                  job_take,
    input logic [          15:0] job_tag,
    input logic [          15:0] mark_tag,
    input logic                  out_push,
    input logic                  out_in_ready,
    input logic                  fetch_push,
    input logic                  prefetch_in_ready,
    input logic                  agc_due,
    input logic                  agc_start_due,
    input logic                  agc_level_add,
    input logic                  agc_change_valid,
    input logic                  agc_change_push,
    input logic                  agc_change_in_ready,
    input logic                  ted_push,
    input logic                  ted_in_ready,
    input logic                  replay_running,
    input logic                  token_issue
);

  localparam logic [2:0] KIND_DATA = 3'd0;
  localparam logic [2:0] KIND_SOB = 3'd1;
  localparam logic [2:0] KIND_EOB = 3'd2;
  localparam logic [2:0] KIND_SOR = 3'd3;
  localparam logic [2:0] KIND_EOP = 3'd5;

  // the unit's registers leave reset one cycle after the inputs
  logic rst;
  assign rst = !rst_n || soft_rst || unit_rst;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // handshakes hold until taken
  mf_stable :
  assert property (m_mf_tvalid && !m_mf_tready |=> m_mf_tvalid && $stable(
      m_mf_tdata
  ) && $stable(
      m_mf_tkind
  ));
  job_stable :
  assert property (m_job_valid && !m_job_ready |=> m_job_valid && $stable(m_job_data));
  res_stable :
  assert property (m_res_valid && !m_res_ready |=> m_res_valid && $stable(m_res_data));
  job_in_stable :
  assert property (s_job_valid && !s_job_ready |=> s_job_valid && $stable(s_job_data));
  uw_in_stable :
  assert property (s_uw_valid && !s_uw_ready |=> s_uw_valid && $stable(
      {s_uw_found, s_uw_pos, s_uw_frac}
  ));

  // readies low while either reset is asserted and in the cycle after, valids from the second
  // reset cycle to the cycle after
  reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !s_job_ready && !s_uw_ready);
  reset_valid :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n || soft_rst |=> !m_mf_tvalid && !m_job_valid && !m_res_valid);
  reset_idle :
  assert property (@(posedge clk) disable iff (1'b0) unit_rst |-> !busy);

  // markers carry the tag alone, and the stream kinds are legal
  marker_data :
  assert property (m_mf_tvalid && (m_mf_tkind != KIND_DATA) |-> m_mf_tdata[31:16] == 16'd0);
  kind_legal :
  assert property (m_mf_tvalid |-> (m_mf_tkind <= KIND_SOR) || (m_mf_tkind == KIND_EOP));

  // queues never refuse an entry
  marker_room :
  assert property (s_smp_tvalid && ((s_smp_tkind == KIND_SOB) || (s_smp_tkind == KIND_EOB)) |-> mark_in_ready);
  output_room :
  assert property (out_push |-> out_in_ready);
  prefetch_room :
  assert property (fetch_push |-> prefetch_in_ready);
  agc_change_room :
  assert property (agc_change_push |-> agc_change_in_ready);
  ted_room :
  assert property (ted_push |-> ted_in_ready);

  // a gain change is due only after it has been computed
  agc_change_ready :
  assert property (agc_due |-> agc_change_valid);

  // the start gain has passed its four pipeline stages after the last measured symbol
  agc_start_settled :
  assert property (agc_start_due |-> !agc_level_add && !$past(
      agc_level_add, 1
  ) && !$past(
      agc_level_add, 2
  ) && !$past(
      agc_level_add, 3
  ) && !$past(
      agc_level_add, 4
  ));

  // input markers alternate, every EOB closes a burst that its SOB opened
  logic input_burst_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      input_burst_reg <= 1'b0;
    end else if (s_smp_tvalid && (s_smp_tkind == KIND_SOB)) begin
      input_burst_reg <= 1'b1;
    end else if (s_smp_tvalid && (s_smp_tkind == KIND_EOB)) begin
      input_burst_reg <= 1'b0;
    end
  end

  input_start_outside :
  assert property (s_smp_tvalid && (s_smp_tkind == KIND_SOB) |-> !input_burst_reg);
  input_end_inside :
  assert property (s_smp_tvalid && (s_smp_tkind == KIND_EOB) |-> input_burst_reg);

  // buffer occupancy
  buffer_bound :
  assert property (held <= 11'd1024);

  // the head job belongs to the start marker it is taken with
  job_tag_match :
  assert property (job_take |-> job_tag == mark_tag);

  // stream order per burst
  logic in_burst_reg;
  logic replay_reg;
  logic answered_reg;
  logic eop_reg;
  logic offered_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_burst_reg <= 1'b0;
      replay_reg   <= 1'b0;
      answered_reg <= 1'b0;
      eop_reg      <= 1'b0;
      offered_reg  <= 1'b0;
    end else begin
      offered_reg <= m_mf_tvalid && !m_mf_tready;
      if (m_mf_tvalid && m_mf_tready) begin
        if (m_mf_tkind == KIND_SOB) begin
          in_burst_reg <= 1'b1;
          replay_reg   <= 1'b0;
          answered_reg <= 1'b0;
          eop_reg      <= 1'b0;
        end else if (m_mf_tkind == KIND_SOR) begin
          replay_reg <= 1'b1;
        end else if (m_mf_tkind == KIND_EOP) begin
          eop_reg <= 1'b1;
        end else if (m_mf_tkind == KIND_EOB) begin
          in_burst_reg <= 1'b0;
        end
      end
      if (s_uw_valid && s_uw_ready) begin
        answered_reg <= 1'b1;
      end
    end
  end

  sob_outside :
  assert property (m_mf_tvalid && (m_mf_tkind == KIND_SOB) |-> !in_burst_reg);
  data_inside :
  assert property (m_mf_tvalid && (m_mf_tkind != KIND_SOB) |-> in_burst_reg);
  sor_once :
  assert property (m_mf_tvalid && (m_mf_tkind == KIND_SOR) |-> !replay_reg && answered_reg);
  one_answer :
  assert property (s_uw_valid && s_uw_ready |-> !answered_reg);

  // one EOP at most, offered before the answer and followed by no pass-1 sample
  eop_once :
  assert property (m_mf_tvalid && (m_mf_tkind == KIND_EOP) |-> !eop_reg);
  eop_before_answer :
  assert property (m_mf_tvalid && !offered_reg && (m_mf_tkind == KIND_EOP) |-> !answered_reg);
  eop_last :
  assert property (m_mf_tvalid && (m_mf_tkind == KIND_DATA) && eop_reg |-> replay_reg);

  // one record per burst, offered after its EOB has left and before the next EOB leaves
  logic owed_reg;
  logic owed_replay_reg;
  logic end_take;
  logic res_take;
  assign end_take = m_mf_tvalid && m_mf_tready && (m_mf_tkind == KIND_EOB);
  assign res_take = m_res_valid && m_res_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      owed_reg <= 1'b0;
      owed_replay_reg <= 1'b0;
    end else if (end_take) begin
      owed_reg <= 1'b1;
      owed_replay_reg <= replay_reg;
    end else if (res_take) begin
      owed_reg <= 1'b0;
    end
  end

  res_after_end :
  assert property (m_res_valid |-> owed_reg);
  end_after_res :
  assert property (end_take |-> !owed_reg);
  res_rate_zero :
  assert property (m_res_valid && !owed_replay_reg |-> m_res_data[15:0] == 16'd0);

  // idle means nothing held
  busy_covers :
  assert property (!busy |-> !m_mf_tvalid && !m_job_valid && !m_res_valid);

  // pass-2 rate of the fastest burst and buffer peak, printed for cases that ask for them
  integer replay_clocks;
  integer replay_tokens;
  integer best_clocks;
  integer best_tokens;
  integer held_peak;
  logic   replay_was_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      replay_clocks  <= 0;
      replay_tokens  <= 0;
      replay_was_reg <= 1'b0;
      best_clocks    <= 0;
      best_tokens    <= 0;
      held_peak      <= 0;
    end else begin
      replay_was_reg <= replay_running;
      if (replay_running) begin
        replay_clocks <= replay_clocks + 1;
        replay_tokens <= replay_tokens + (token_issue ? 1 : 0);
      end else if (replay_was_reg) begin
        if (replay_tokens * best_clocks > best_tokens * replay_clocks || best_clocks == 0) begin
          best_clocks <= replay_clocks;
          best_tokens <= replay_tokens;
        end
        replay_clocks <= 0;
        replay_tokens <= 0;
      end
      if (held > held_peak) begin
        held_peak <= held;
      end
    end
  end

  final begin
    if ($test$plusargs("tim_figures")) begin
      $display(
          "figure: pass 2 of the fastest burst %0d interpolants in %0d clocks, buffer peak %0d samples",
          best_tokens, best_clocks, held_peak);
    end
  end

  cover_replay :
  cover property (m_mf_tvalid && m_mf_tready && (m_mf_tkind == KIND_SOR));
  cover_stall :
  cover property (m_mf_tvalid && !m_mf_tready);
  cover_eop :
  cover property (m_mf_tvalid && m_mf_tready && (m_mf_tkind == KIND_EOP));
  cover_record_stall :
  cover property (m_res_valid && !m_res_ready);

endmodule

bind hhb_tim hhb_tim_chk u_hhb_tim_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .soft_rst           (soft_rst),
    .unit_rst           (rst),
    .s_smp_tvalid       (s_smp_tvalid),
    .s_smp_tkind        (s_smp_tkind),
    .s_job_valid        (s_job_valid),
    .s_job_ready        (s_job_ready),
    .s_job_data         (s_job_data),
    .m_job_valid        (m_job_valid),
    .m_job_ready        (m_job_ready),
    .m_job_data         (m_job_data),
    .m_mf_tvalid        (m_mf_tvalid),
    .m_mf_tready        (m_mf_tready),
    .m_mf_tdata         (m_mf_tdata),
    .m_mf_tkind         (m_mf_tkind),
    .m_res_valid        (m_res_valid),
    .m_res_ready        (m_res_ready),
    .m_res_data         (m_res_data),
    .s_uw_valid         (s_uw_valid),
    .s_uw_ready         (s_uw_ready),
    .s_uw_found         (s_uw_found),
    .s_uw_pos           (s_uw_pos),
    .s_uw_frac          (s_uw_frac),
    .busy               (busy),
    .mark_in_ready      (u_buf.mark_in_ready),
    .held               (u_buf.held),
    .job_take           (u_seq.s_job_valid && u_seq.s_job_ready),
    .job_tag            (u_seq.s_job_data[`HHB_RSMP_JOB_TAG]),
    .mark_tag           (u_seq.mark_tag),
    .out_push           (out_push),
    .out_in_ready       (out_in_ready),
    .fetch_push         (u_seq.fetch_valid_reg),
    .prefetch_in_ready  (u_seq.pf_in_ready),
    .agc_due            (u_agc.due),
    .agc_start_due      (u_agc.start_due),
    .agc_level_add      (u_agc.level_add),
    .agc_change_valid   (u_agc.step_valid),
    .agc_change_push    (u_agc.step_push),
    .agc_change_in_ready(u_agc.step_in_ready),
    .ted_push           (u_ted.f_valid_reg && !u_ted.bypass),
    .ted_in_ready       (u_ted.step_in_ready),
    .replay_running     (u_seq.running && u_seq.pass2_reg),
    .token_issue        (u_seq.issue)
);
