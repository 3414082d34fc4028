`include "hhb_defs.vh"

module hhb_trk (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       soft_rst,
    input  wire                       s_sym_tvalid,
    output wire                       s_sym_tready,
    input  wire [      `HHB_IQ_W-1:0] s_sym_tdata,
    input  wire [    `HHB_KIND_W-1:0] s_sym_tkind,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    input  wire [ `HHB_ACQ_JOB_W-1:0] s_job_data,
    output wire                       m_job_valid,
    input  wire                       m_job_ready,
    output wire [ `HHB_TRK_JOB_W-1:0] m_job_data,
    output wire                       m_llr_tvalid,
    input  wire                       m_llr_tready,
    output wire [`HHB_LLR_BEAT_W-1:0] m_llr_tdata,
    output wire [    `HHB_KIND_W-1:0] m_llr_tkind,
    output wire                       m_res_valid,
    input  wire                       m_res_ready,
    output wire [               16:0] m_res_data,
    output wire                       busy
);

  localparam integer JOB_W = `HHB_ACQ_JOB_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer IQ_W = `HHB_IQ_W;
  localparam integer LLR_BEAT_W = `HHB_LLR_BEAT_W;
  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer INTEG_W = 56;
  localparam integer JOB_DEPTH = 2;
  localparam integer JOB_LEVEL_W = 2;
  localparam integer OUT_DEPTH = 32;
  localparam integer QUEUE_DEPTH = OUT_DEPTH - 1;
  localparam integer QUEUE_LEVEL_W = 5;
  localparam integer OUT_W = KIND_W + LLR_BEAT_W;
  localparam integer CREDIT_W = 6;
  localparam integer INFO_W = KIND_W + 2;
  localparam integer FREQ_W = 16;
  localparam integer RES_W = FREQ_W + 1;

  // info field carried beside each beat
  localparam integer INFO_FILL = 0;
  localparam integer INFO_PILOT = 1;
  localparam integer INFO_KIND_LSB = 2;

  // The valid outputs come straight from flops that clear at the end of the
  // first reset cycle, because a reset input arrives too late for a gate ahead
  // of an output. Every receiver ignores a valid in that cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rst_in;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // job queue
  wire                     job_valid;
  wire                     job_fifo_ready;
  wire [        JOB_W-1:0] job_head;
  wire                     job_pop;

  // queue levels and the output queue ready are observed by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  JOB_LEVEL_W-1:0] job_level;
  wire                     out_fifo_ready;
  wire [QUEUE_LEVEL_W-1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */

  hhb_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (JOB_DEPTH),
      .LEVEL_W(JOB_LEVEL_W)
  ) u_job_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_job_valid && port_open),
      .s_ready(job_fifo_ready),
      .s_data (s_job_data),
      .m_valid(job_valid),
      .m_ready(job_pop),
      .m_data (job_head),
      .level  (job_level)
  );

  assign s_job_ready = job_fifo_ready && port_open;

  // job of the burst in progress, whose ring ratio was read at the queue head
  /* verilator lint_off UNUSEDSIGNAL */
  reg [JOB_W-1:0] work_job_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (job_pop) begin
      work_job_reg <= job_head;
    end
  end

  wire [1:0] work_mod = work_job_reg[`HHB_ACQ_JOB_MOD];
  wire work_empty = work_job_reg[`HHB_ACQ_JOB_NO_UW] || work_job_reg[`HHB_ACQ_JOB_LATE];

  // input control
  wire eob_pending;
  wire credit_ok;
  wire credit_ok_next;
  wire admit_next;
  wire setup_done;
  wire burst_start;
  wire trunc;
  wire p_valid;
  wire [KIND_W-1:0] p_kind;
  wire p_pilot;
  wire p_fill;
  wire [IQ_W-1:0] p_data;
  wire ctrl_active;

  hhb_trk_ctrl u_ctrl (
      .clk           (clk),
      .rst           (rst),
      .port_open     (port_open),
      .s_sym_tvalid  (s_sym_tvalid),
      .s_sym_tready  (s_sym_tready),
      .s_sym_tdata   (s_sym_tdata),
      .s_sym_tkind   (s_sym_tkind),
      .job_valid     (job_valid),
      .eob_pending   (eob_pending),
      .credit_ok     (credit_ok),
      .credit_ok_next(credit_ok_next),
      .setup_done    (setup_done),
      .mod           (work_mod),
      .zsel          (work_job_reg[`HHB_ACQ_JOB_ZSEL]),
      .ncw           (work_job_reg[`HHB_ACQ_JOB_NCW]),
      .pilot_np      (work_job_reg[`HHB_ACQ_JOB_PILOT_NP]),
      .pilot_lp      (work_job_reg[`HHB_ACQ_JOB_PILOT_LP]),
      .empty         (work_empty),
      .job_pop       (job_pop),
      .burst_start   (burst_start),
      .trunc         (trunc),
      .admit_next    (admit_next),
      .p_valid       (p_valid),
      .p_kind        (p_kind),
      .p_pilot       (p_pilot),
      .p_fill        (p_fill),
      .p_data        (p_data),
      .active        (ctrl_active)
  );

  // ring radii of the burst
  wire [15:0] radius_inner;
  wire [15:0] radius_outer;
  wire [15:0] square_inner;
  wire [15:0] square_outer;
  wire [19:0] ring_threshold;

  hhb_trk_setup u_setup (
      .clk         (clk),
      .rst         (rst),
      .start       (job_pop),
      .mod         (job_head[`HHB_ACQ_JOB_MOD]),
      .ring        (job_head[`HHB_ACQ_JOB_RING]),
      .done        (setup_done),
      .radius_inner(radius_inner),
      .radius_outer(radius_outer),
      .square_inner(square_inner),
      .square_outer(square_outer),
      .threshold   (ring_threshold)
  );

  // normalization, angle and magnitude
  wire [INFO_W-1:0] p_info = {p_kind, p_pilot, p_fill};
  wire              front_valid;
  wire [INFO_W-1:0] front_info;
  wire [      15:0] front_yn_i;
  wire [      15:0] front_yn_q;
  wire [      15:0] front_angle;
  wire              front_outer;
  wire [      16:0] front_gain_prop;
  wire [      16:0] front_gain_integ;
  wire              front_loop;

  hhb_trk_front #(
      .INFO_W(INFO_W)
  ) u_front (
      .clk           (clk),
      .rst           (rst),
      .s_valid       (p_valid),
      .s_info        (p_info),
      .s_skip        (p_fill || (p_kind != `HHB_KIND_DATA)),
      .s_data        (p_data),
      .inv_amp       (work_job_reg[`HHB_ACQ_JOB_INV_AMP]),
      .ring_threshold(ring_threshold),
      .k1            (work_job_reg[`HHB_ACQ_JOB_PLL_K1]),
      .k2            (work_job_reg[`HHB_ACQ_JOB_PLL_K2]),
      .m_valid       (front_valid),
      .m_info        (front_info),
      .m_yn_i        (front_yn_i),
      .m_yn_q        (front_yn_q),
      .m_angle       (front_angle),
      .m_outer       (front_outer),
      .m_gain_prop   (front_gain_prop),
      .m_gain_integ  (front_gain_integ)
  );

  // pilots and data symbols enter the loop, markers and zero beats pass by
  assign front_loop = (front_info[INFO_W-1:INFO_KIND_LSB] == `HHB_KIND_DATA) && !front_info[INFO_FILL];

  wire              pll_valid;
  wire [INFO_W-1:0] pll_info;
  wire [      15:0] pll_w_i;
  wire [      15:0] pll_w_q;
  wire [FREQ_W-1:0] freq_track;

  hhb_trk_pll #(
      .INFO_W (INFO_W),
      .INTEG_W(INTEG_W)
  ) u_pll (
      .clk         (clk),
      .rst         (rst),
      .burst_start (burst_start),
      .mod         (work_mod),
      .phase       (work_job_reg[`HHB_ACQ_JOB_PHASE]),
      .freq_coarse (work_job_reg[`HHB_ACQ_JOB_FREQ_COARSE]),
      .s_valid     (front_valid),
      .s_info      (front_info),
      .s_loop      (front_loop),
      .s_pilot     (front_info[INFO_PILOT]),
      .s_yn_i      (front_yn_i),
      .s_yn_q      (front_yn_q),
      .s_angle     (front_angle),
      .s_outer     (front_outer),
      .s_gain_prop (front_gain_prop),
      .s_gain_integ(front_gain_integ),
      .m_valid     (pll_valid),
      .m_info      (pll_info),
      .m_w_i       (pll_w_i),
      .m_w_q       (pll_w_q),
      .freq_track  (freq_track)
  );

  // demapper, markers take no demapper clock
  wire demap_skip = pll_info[INFO_FILL] || (pll_info[INFO_W-1:INFO_KIND_LSB] != `HHB_KIND_DATA);
  wire demap_valid;
  wire [INFO_W-1:0] demap_info;
  wire [LLR_BEAT_W-1:0] demap_llr;

  hhb_trk_demap #(
      .INFO_W(INFO_W)
  ) u_demap (
      .clk         (clk),
      .rst         (rst),
      .mod         (work_mod),
      .radius_inner(radius_inner),
      .radius_outer(radius_outer),
      .square_inner(square_inner),
      .square_outer(square_outer),
      .snr         (work_job_reg[`HHB_ACQ_JOB_SNR]),
      .s_valid     (pll_valid),
      .s_info      (pll_info),
      .s_zero      (demap_skip),
      .s_w_i       (pll_w_i),
      .s_w_q       (pll_w_q),
      .m_valid     (demap_valid),
      .m_info      (demap_info),
      .m_llr       (demap_llr)
  );

  // marker tags
  reg [TAG_W-1:0] sob_tag_reg;
  reg [TAG_W-1:0] eob_tag_reg;

  always @(posedge clk) begin
    if (p_valid && (p_kind == `HHB_KIND_SOB)) begin
      sob_tag_reg <= p_data[TAG_W-1:0];
    end
    if (p_valid && (p_kind == `HHB_KIND_EOB)) begin
      eob_tag_reg <= p_data[TAG_W-1:0];
    end
  end

  // output queue, pilots leave the datapath here
  wire [KIND_W-1:0] demap_kind = demap_info[INFO_W-1:INFO_KIND_LSB];
  wire              out_push = demap_valid && !demap_info[INFO_PILOT];
  wire              discard = demap_valid && demap_info[INFO_PILOT];
  reg  [ OUT_W-1:0] out_entry;

  always @(*) begin
    case (demap_kind)
      `HHB_KIND_SOB: out_entry = {demap_kind, {(LLR_BEAT_W - TAG_W) {1'b0}}, sob_tag_reg};
      `HHB_KIND_EOB: out_entry = {demap_kind, {(LLR_BEAT_W - TAG_W) {1'b0}}, eob_tag_reg};
      default: out_entry = {demap_kind, demap_llr};
    endcase
  end

  // The oldest beat waits in a register at the port and the rest in the
  // queue behind it, so the llr port is driven from flops. A beat goes straight
  // to the port register when the queue is empty, which keeps the latency of a
  // plain queue.
  reg              beat_valid_reg;
  reg  [OUT_W-1:0] beat_reg;
  wire             out_pop;
  wire             queue_valid;
  wire [OUT_W-1:0] queue_head;
  wire             beat_load = !beat_valid_reg || out_pop;
  wire             queue_pop = beat_load && queue_valid;
  wire             queue_push = out_push && !(beat_load && !queue_valid);

  hhb_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (QUEUE_DEPTH),
      .LEVEL_W(QUEUE_LEVEL_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(queue_push),
      .s_ready(out_fifo_ready),
      .s_data (out_entry),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_head),
      .level  (out_level)
  );

  wire [OUT_W-1:0] beat_fill = queue_valid ? queue_head : out_entry;
  wire beat_valid_next = beat_load ? (queue_valid || out_push) : beat_valid_reg;

  always @(posedge clk) begin
    if (beat_load) begin
      beat_reg <= beat_fill;
    end
    if (valid_rst) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= beat_valid_next;
    end
  end

  // admission credit covers the datapath and the output queue
  reg [CREDIT_W-1:0] credit_reg;

  wire admit = p_valid;
  wire [CREDIT_W-1:0] credit_base = credit_reg + {{(CREDIT_W - 1) {1'b0}}, admit} -
      {{(CREDIT_W - 1) {1'b0}}, discard};
  wire [CREDIT_W-1:0] credit_next = credit_base - {{(CREDIT_W - 1) {1'b0}}, out_pop};

  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      credit_reg <= credit_next;
    end
  end

  // An admission needs credit_reg + p_valid below OUT_DEPTH. The flag is
  // registered from the next credit with the late out_pop as the last select,
  // so the symbol inputs reach s_sym_tready and the counters through no adder.
  reg  credit_ok_reg;

  wire base_below_last = (credit_base < OUT_DEPTH[CREDIT_W-1:0] - 1'b1);
  wire base_below_full = (credit_base < OUT_DEPTH[CREDIT_W-1:0]);
  wire base_below_over = (credit_base < OUT_DEPTH[CREDIT_W-1:0] + 1'b1);
  wire credit_ok_pop = admit_next ? base_below_full : base_below_over;
  wire credit_ok_hold = admit_next ? base_below_last : base_below_full;

  assign credit_ok_next = out_pop ? credit_ok_pop : credit_ok_hold;

  always @(posedge clk) begin
    if (rst) begin
      credit_ok_reg <= 1'b1;
    end else begin
      credit_ok_reg <= credit_ok_next;
    end
  end

  assign credit_ok = credit_ok_reg;

  // llr port, outgoing job and burst result
  reg m_job_valid_reg;
  reg eob_pending_reg;
  reg res_valid_reg;
  reg [RES_W-1:0] res_data_reg;
  reg llr_valid_reg;

  wire [KIND_W-1:0] head_kind = beat_reg[OUT_W-1:LLR_BEAT_W];
  wire head_eob = (head_kind == `HHB_KIND_EOB);
  wire eob_leaves = out_pop && head_eob;
  wire job_valid_next = burst_start || (m_job_valid_reg && !m_job_ready);
  wire res_valid_next = eob_leaves || (res_valid_reg && !m_res_ready);

  // The job leaves ahead of its SOB because the deinterleaver takes its job at
  // the SOB. Passing it with the EOB would deadlock against that. The EOB waits
  // for the previous result to be taken, so its own result has a free register.
  // The valid is registered from the next state of all three registers, so
  // the port is driven from a flop.
  wire [KIND_W-1:0] beat_kind_next = beat_load ? beat_fill[OUT_W-1:LLR_BEAT_W] : head_kind;
  wire llr_valid_next = beat_valid_next &&
      !((beat_kind_next == `HHB_KIND_SOB) && job_valid_next) &&
      !((beat_kind_next == `HHB_KIND_EOB) && res_valid_next);

  assign m_llr_tvalid = llr_valid_reg;
  assign m_llr_tdata = beat_reg[LLR_BEAT_W-1:0];
  assign m_llr_tkind = head_kind;
  assign out_pop = m_llr_tvalid && m_llr_tready;

  wire eob_admit = p_valid && (p_kind == `HHB_KIND_EOB);

  // the job register stays unchanged until the next job is popped, which
  // happens only after this one has been taken
  wire [`HHB_TRK_JOB_W-1:0] started_job = work_job_reg[`HHB_ACQ_JOB_ONWARD];

  // the loop settles several clocks before the EOB reaches the output queue
  always @(posedge clk) begin
    if (eob_leaves) begin
      res_data_reg <= {trunc, freq_track};
    end
    if (rst) begin
      eob_pending_reg <= 1'b0;
    end else if (eob_admit) begin
      eob_pending_reg <= 1'b1;
    end else if (eob_leaves) begin
      eob_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (valid_rst) begin
      m_job_valid_reg <= 1'b0;
      res_valid_reg   <= 1'b0;
      llr_valid_reg   <= 1'b0;
    end else begin
      m_job_valid_reg <= job_valid_next;
      res_valid_reg   <= res_valid_next;
      llr_valid_reg   <= llr_valid_next;
    end
  end

  assign m_job_valid = m_job_valid_reg;
  assign m_job_data = started_job;
  assign eob_pending = eob_pending_reg || eob_admit;
  assign m_res_valid = res_valid_reg;
  assign m_res_data = res_data_reg;

  // the state is stale until the registered reset has cleared it
  assign busy = !rst && (job_valid || ctrl_active || eob_pending_reg || m_job_valid_reg ||
      res_valid_reg || (credit_reg != {CREDIT_W{1'b0}}) || p_valid);

endmodule
