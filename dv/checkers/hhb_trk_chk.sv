`include "hhb_defs.vh"

module hhb_trk_chk (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       soft_rst,
    input wire                       unit_rst,
    input wire                       s_sym_tvalid,
    input wire                       s_sym_tready,
    input wire [      `HHB_IQ_W-1:0] s_sym_tdata,
    input wire [    `HHB_KIND_W-1:0] s_sym_tkind,
    input wire                       s_job_valid,
    input wire                       s_job_ready,
    input wire [ `HHB_ACQ_JOB_W-1:0] s_job_data,
    input wire                       m_job_valid,
    input wire                       m_job_ready,
    input wire [ `HHB_TRK_JOB_W-1:0] m_job_data,
    input wire                       m_llr_tvalid,
    input wire                       m_llr_tready,
    input wire [`HHB_LLR_BEAT_W-1:0] m_llr_tdata,
    input wire [    `HHB_KIND_W-1:0] m_llr_tkind,
    input wire                       m_res_valid,
    input wire                       m_res_ready,
    input wire [               16:0] m_res_data,
    input wire                       busy,
    input wire                       job_valid,
    input wire                       job_pop,
    // only a few job fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ `HHB_ACQ_JOB_W-1:0] work_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       out_push,
    input wire                       beat_valid,
    input wire                       out_fifo_ready,
    input wire [                5:0] credit,
    input wire                       credit_ok,
    input wire                       admit,
    input wire                       take_symbol,
    input wire                       take_sob,
    input wire                       take_fill,
    input wire                       take_eob,
    input wire [                2:0] ctrl_state,
    input wire [               55:0] pll_integ,
    input wire                       eob_held,
    input wire                       pll_ahead,
    input wire                       pll_a_loop,
    input wire                       pll_b_loop,
    input wire                       pll_c_loop,
    input wire                       demap_compute,
    input wire [                8:0] demap_phase,
    input wire                       front_turn,
    input wire                       front_compute,
    input wire                       rotate_loop
);

  localparam [5:0] CREDIT_MAX = 6'd32;
  localparam [5:0] LLR_MOST_NEGATIVE = 6'b100000;
  localparam integer RES_TRUNC = 16;
  localparam [2:0] CTRL_IDLE = 3'd0;
  localparam [2:0] CTRL_RUN = 3'd2;
  localparam [2:0] CTRL_TAIL = 3'd4;

  // the unit's registers leave reset one cycle after the inputs
  wire rst = !rst_n || soft_rst || unit_rst;

  wire llr_take = m_llr_tvalid && m_llr_tready;
  wire res_take = m_res_valid && m_res_ready;
  wire is_sob = (m_llr_tkind == `HHB_KIND_SOB);
  wire is_eob = (m_llr_tkind == `HHB_KIND_EOB);
  wire is_data = (m_llr_tkind == `HHB_KIND_DATA);

  // data symbols a burst must carry, which reads only a few job fields
  /* verilator lint_off UNUSEDSIGNAL */
  function [19:0] burst_symbols;
    input [`HHB_ACQ_JOB_W-1:0] job;
    reg [19:0] per_codeword;
    begin
      case (job[`HHB_ACQ_JOB_MOD])
        `HHB_MOD_8PSK: per_codeword = 20'd256;
        `HHB_MOD_16APSK: per_codeword = 20'd192;
        default: per_codeword = 20'd384;
      endcase
      per_codeword = per_codeword << job[`HHB_ACQ_JOB_ZSEL];
      if (job[`HHB_ACQ_JOB_NO_UW] || job[`HHB_ACQ_JOB_LATE]) begin
        burst_symbols = 20'd0;
      end else begin
        burst_symbols = per_codeword * job[`HHB_ACQ_JOB_NCW];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tracked frequency from the loop integrator
  function [15:0] tracked_frequency;
    input [15:0] coarse;
    input [55:0] integ;
    reg signed [63:0] sum;
    begin
      sum = $signed({{48{coarse[15]}}, coarse}) +
          (($signed({{8{integ[55]}}, integ}) + 64'sd2097152) >>> 22);
      if (sum > 64'sd32767) begin
        tracked_frequency = 16'h7fff;
      end else if (sum < -64'sd32768) begin
        tracked_frequency = 16'h8000;
      end else begin
        tracked_frequency = sum[15:0];
      end
    end
  endfunction

  // output burst framing
  reg                      in_burst_reg;
  reg [              19:0] data_count_reg;
  reg [              19:0] eob_count_reg;
  reg [              15:0] sob_tag_reg;
  reg [`HHB_ACQ_JOB_W-1:0] sent_job_reg;
  reg                      filled_reg;
  reg                      record_owed_reg;
  reg [              16:0] record_reg;
  reg                      record_empty_reg;
  reg [              15:0] record_coarse_reg;

  always @(posedge clk) begin
    // the sent record lacks the fields that end here, so the job register is kept
    if (m_job_valid && m_job_ready) begin
      sent_job_reg <= work_job;
    end
    if (take_sob) begin
      filled_reg <= 1'b0;
    end else if (take_fill) begin
      filled_reg <= 1'b1;
    end
    if (llr_take && is_eob) begin
      record_reg <= {filled_reg, tracked_frequency(work_job[`HHB_ACQ_JOB_FREQ_COARSE], pll_integ)};
      record_empty_reg <= work_job[`HHB_ACQ_JOB_NO_UW] || work_job[`HHB_ACQ_JOB_LATE];
      record_coarse_reg <= work_job[`HHB_ACQ_JOB_FREQ_COARSE];
    end
    if (rst) begin
      record_owed_reg <= 1'b0;
    end else if (llr_take && is_eob) begin
      record_owed_reg <= 1'b1;
    end else if (res_take) begin
      record_owed_reg <= 1'b0;
    end
    if (rst) begin
      in_burst_reg   <= 1'b0;
      data_count_reg <= 20'd0;
    end else if (llr_take) begin
      if (is_sob) begin
        in_burst_reg   <= 1'b1;
        data_count_reg <= 20'd0;
        sob_tag_reg    <= m_llr_tdata[15:0];
      end else if (is_eob) begin
        in_burst_reg  <= 1'b0;
        eob_count_reg <= data_count_reg;
      end else begin
        data_count_reg <= data_count_reg + 20'd1;
      end
    end
  end

  // handshakes
  assert property (@(posedge clk) disable iff (rst)
    m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(
      m_llr_tdata
  ) && $stable(
      m_llr_tkind
  ))
  else $error("m_llr beat changed before it was taken");

  assert property (@(posedge clk) disable iff (rst)
    m_job_valid && !m_job_ready |=> m_job_valid && $stable(
      m_job_data
  ))
  else $error("m_job changed before it was taken");

  assert property (@(posedge clk) disable iff (rst)
    s_sym_tvalid && !s_sym_tready |=> s_sym_tvalid && $stable(
      s_sym_tdata
  ) && $stable(
      s_sym_tkind
  ))
  else $error("s_sym beat changed before it was taken");

  assert property (@(posedge clk) disable iff (rst)
    s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      s_job_data
  ))
  else $error("s_job changed before it was taken");

  assert property (@(posedge clk) disable iff (rst)
    m_res_valid && !m_res_ready |=> m_res_valid && $stable(
      m_res_data
  ))
  else $error("m_res record changed before it was taken");

  // Readies are low while either reset is asserted and in the cycle after, and
  // valids from the second reset cycle to the cycle after. The valid rule
  // follows the reset inputs rather than unit_rst, because with random initial
  // values the registered reset can start high while the valid flops hold junk.
  assert property (@(posedge clk) rst |-> !s_sym_tready && !s_job_ready)
  else $error("ready high during reset");
  assert property (@(posedge clk) !rst_n || soft_rst |=> !m_llr_tvalid && !m_job_valid && !m_res_valid)
  else $error("valid high from the second reset cycle");

  // output framing and contents
  assert property (@(posedge clk) disable iff (rst) llr_take && is_sob |-> !in_burst_reg)
  else $error("SOB inside a burst");

  assert property (@(posedge clk) disable iff (rst) llr_take && !is_sob |-> in_burst_reg)
  else $error("beat outside a burst");

  assert property (@(posedge clk) disable iff (rst) m_llr_tvalid |-> is_sob || is_eob || is_data)
  else $error("illegal beat kind on m_llr");

  assert property (@(posedge clk) disable iff (rst)
    m_llr_tvalid && !is_data |-> m_llr_tdata[`HHB_LLR_BEAT_W-1:16] == 0)
  else $error("marker with data bits");

  assert property (@(posedge clk) disable iff (rst)
    llr_take && is_eob |-> m_llr_tdata[15:0] == sob_tag_reg)
  else $error("EOB tag differs from its SOB");

  assert property (@(posedge clk) disable iff (rst)
    m_llr_tvalid && is_data |-> m_llr_tdata[5:0] != LLR_MOST_NEGATIVE &&
      m_llr_tdata[11:6] != LLR_MOST_NEGATIVE && m_llr_tdata[17:12] != LLR_MOST_NEGATIVE &&
      m_llr_tdata[23:18] != LLR_MOST_NEGATIVE)
  else $error("LLR outside -31..31");

  assert property (@(posedge clk) disable iff (rst)
    m_llr_tvalid && is_data && work_job[`HHB_ACQ_JOB_MOD] == `HHB_MOD_QPSK |-> m_llr_tdata[23:12] == 0)
  else $error("unused QPSK lanes not zero");

  assert property (@(posedge clk) disable iff (rst)
    m_llr_tvalid && is_data && work_job[`HHB_ACQ_JOB_MOD] == `HHB_MOD_8PSK |-> m_llr_tdata[23:18] == 0)
  else $error("unused 8PSK lane not zero");

  // the job leaves ahead of its SOB, and the burst carries NCW x N / m beats
  assert property (@(posedge clk) disable iff (rst) llr_take && is_sob |-> !m_job_valid)
  else $error("SOB left before its job");

  assert property (@(posedge clk) disable iff (rst)
    llr_take && is_sob |-> m_llr_tdata[15:0] == sent_job_reg[`HHB_ACQ_JOB_TAG])
  else $error("SOB tag differs from the job sent ahead of it");

  assert property (@(posedge clk) disable iff (rst)
    llr_take && is_eob |=> eob_count_reg == burst_symbols(
      sent_job_reg
  ))
  else $error("data beats of the burst differ from NCW x N / m");

  // one record per burst, pushed as the EOB leaves and taken before the next EOB
  assert property (@(posedge clk) disable iff (rst) llr_take && is_eob |-> !record_owed_reg)
  else $error("EOB left while the previous record was still offered");

  assert property (@(posedge clk) disable iff (rst) llr_take && is_eob |=> m_res_valid)
  else $error("no record offered after the EOB left");

  assert property (@(posedge clk) disable iff (rst) m_res_valid |-> record_owed_reg)
  else $error("record offered without an EOB");

  assert property (@(posedge clk) disable iff (rst) m_res_valid |-> m_res_data == record_reg)
  else $error("record differs from TRUNC and the loop integrator of its burst");

  assert property (@(posedge clk) disable iff (rst)
    m_res_valid && record_empty_reg |-> m_res_data == {1'b0, record_coarse_reg})
  else $error("empty burst record differs from FREQ_COARSE with TRUNC 0");

  // input side
  // beats outside a burst and after the last data symbol are dropped
  wire sym_drop = s_sym_tvalid && (
      (ctrl_state == CTRL_IDLE && s_sym_tkind != `HHB_KIND_SOB) ||
      (ctrl_state == CTRL_RUN && s_sym_tkind != `HHB_KIND_DATA && s_sym_tkind != `HHB_KIND_EOB) ||
      (ctrl_state == CTRL_TAIL && s_sym_tkind != `HHB_KIND_EOB));

  assert property (@(posedge clk) disable iff (rst)
    s_sym_tready == (take_sob || take_symbol || take_eob || sym_drop))
  else $error("s_sym_tready differs from the admissions and drops of the symbol sequence");

  assert property (@(posedge clk) disable iff (rst) take_symbol |=> !take_symbol)
  else $error("two symbols in consecutive clocks");

  // the shared stages of the demapper and the cordic take two clocks per symbol
  assert property (@(posedge clk) disable iff (rst) demap_compute |=> !demap_compute)
  else $error("two symbols in consecutive clocks at the demapper");

  // each stage's first-half flag is the symbol that entered as many clocks before
  reg [8:0] demap_history_reg;

  always @(posedge clk) begin
    if (rst) demap_history_reg <= 9'd0;
    else demap_history_reg <= {demap_history_reg[7:0], demap_compute};
  end

  assert property (@(posedge clk) disable iff (rst) demap_phase == demap_history_reg)
  else $error("demapper stage flags differ from the symbols taken");

  assert property (@(posedge clk) disable iff (rst) front_turn |=> !front_turn)
  else $error("two symbols in consecutive clocks at the cordic");

  assert property (@(posedge clk) disable iff (rst) front_compute |=> !front_compute)
  else $error("two symbols in consecutive clocks at the normalization multiplier");

  assert property (@(posedge clk) disable iff (rst) rotate_loop |=> !rotate_loop)
  else $error("two symbols in consecutive clocks at the derotation multipliers");

  assert property (@(posedge clk) disable iff (rst) take_sob |-> !m_job_valid)
  else $error("burst started while the previous job was still offered");

  assert property (@(posedge clk) disable iff (rst)
    take_sob |-> s_sym_tdata[15:0] == work_job[`HHB_ACQ_JOB_TAG])
  else $error("SOB tag differs from the head job");

  // the registered valid follows the port register and the hold of SOB and EOB
  assert property (@(posedge clk) disable iff (rst)
    m_llr_tvalid == (beat_valid && !(is_sob && m_job_valid) && !(is_eob && m_res_valid)))
  else $error("m_llr_tvalid differs from the port register and the SOB and EOB holds");

  // output queue and admission credit
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_fifo_ready)
  else $error("output queue overflow");

  assert property (@(posedge clk) disable iff (rst) credit <= CREDIT_MAX)
  else $error("admission credit above the output queue depth");

  // one admission is already registered in p_valid when the credit is used
  assert property (@(posedge clk) disable iff (rst)
    credit_ok == (({1'b0, credit} + {6'd0, admit}) < {1'b0, CREDIT_MAX}))
  else $error("registered credit flag differs from the credit");

  // a pending nco update never coexists with a younger loop symbol
  assert property (@(posedge clk) disable iff (rst) pll_ahead |-> !pll_a_loop && !pll_b_loop && !pll_c_loop)
  else $error("pll phase hold with a younger symbol in flight");

  assert property (@(posedge clk) disable iff (rst) job_valid || m_job_valid || m_llr_tvalid |-> busy)
  else $error("busy low while a job or beat is held");

  assert property (@(posedge clk) disable iff (rst) job_pop |-> job_valid)
  else $error("job popped from an empty queue");

  // cover points
  cover property (@(posedge clk) disable iff (rst) llr_take && is_eob && data_count_reg == 20'd0);
  cover property (@(posedge clk) disable iff (rst) m_job_valid && !m_job_ready);
  cover property (@(posedge clk) disable iff (rst) pll_ahead);
  cover property (@(posedge clk) disable iff (rst) credit == CREDIT_MAX);
  cover property (@(posedge clk) disable iff (rst) m_res_valid && !m_res_ready);
  cover property (@(posedge clk) disable iff (rst) m_res_valid && m_res_data[RES_TRUNC]);
  cover property (@(posedge clk) disable iff (rst) eob_held);

endmodule

bind hhb_trk hhb_trk_chk u_trk_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .soft_rst      (soft_rst),
    .unit_rst      (rst),
    .s_sym_tvalid  (s_sym_tvalid),
    .s_sym_tready  (s_sym_tready),
    .s_sym_tdata   (s_sym_tdata),
    .s_sym_tkind   (s_sym_tkind),
    .s_job_valid   (s_job_valid),
    .s_job_ready   (s_job_ready),
    .s_job_data    (s_job_data),
    .m_job_valid   (m_job_valid),
    .m_job_ready   (m_job_ready),
    .m_job_data    (m_job_data),
    .m_llr_tvalid  (m_llr_tvalid),
    .m_llr_tready  (m_llr_tready),
    .m_llr_tdata   (m_llr_tdata),
    .m_llr_tkind   (m_llr_tkind),
    .m_res_valid   (m_res_valid),
    .m_res_ready   (m_res_ready),
    .m_res_data    (m_res_data),
    .busy          (busy),
    .job_valid     (job_valid),
    .job_pop       (job_pop),
    .work_job      (work_job_reg),
    .out_push      (out_push),
    .beat_valid    (beat_valid_reg),
    .out_fifo_ready(out_fifo_ready),
    .credit        (credit_reg),
    .credit_ok     (credit_ok),
    .admit         (admit),
    .take_symbol   (u_ctrl.take_symbol),
    .take_sob      (u_ctrl.take_sob),
    .take_fill     (u_ctrl.take_fill),
    .take_eob      (u_ctrl.take_eob),
    .ctrl_state    (u_ctrl.state_reg),
    .pll_integ     ({u_pll.integ_high_reg, u_pll.integ_low_reg}),
    .eob_held      (beat_valid_reg && head_eob && res_valid_reg),
    .pll_ahead     (u_pll.ahead_reg),
    .pll_a_loop    (u_pll.a_loop_reg),
    .pll_b_loop    (u_pll.b_loop_reg),
    .pll_c_loop    (u_pll.c_loop_reg),
    .demap_compute (u_demap.compute),
    .demap_phase   (u_demap.phase_reg),
    .front_turn    (u_front.turn_reg[0]),
    .front_compute (u_front.compute),
    .rotate_loop   (u_pll.r1_loop_reg)
);
