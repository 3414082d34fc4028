`include "hhb_defs.vh"

module hhb_tim (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       soft_rst,
    input  wire                       s_smp_tvalid,
    input  wire [               31:0] s_smp_tdata,
    input  wire [                2:0] s_smp_tkind,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    input  wire [`HHB_RSMP_JOB_W-1:0] s_job_data,
    output wire                       m_job_valid,
    input  wire                       m_job_ready,
    output wire [ `HHB_TIM_JOB_W-1:0] m_job_data,
    output wire                       m_mf_tvalid,
    input  wire                       m_mf_tready,
    output wire [               31:0] m_mf_tdata,
    output wire [                2:0] m_mf_tkind,
    output wire                       m_res_valid,
    input  wire                       m_res_ready,
    output wire [               16:0] m_res_data,
    input  wire                       s_uw_valid,
    output wire                       s_uw_ready,
    input  wire                       s_uw_found,
    input  wire [               15:0] s_uw_pos,
    input  wire [               15:0] s_uw_frac,
    output wire                       ovf_sample,
    output wire                       busy
);

  localparam integer JOB_W = `HHB_RSMP_JOB_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer ADDR_W = 10;
  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer MARK_W = 1 + TAG_W + COUNT_W + 1;
  localparam integer JOB_DEPTH = 4;
  localparam integer AGC_MEASURE = 8;
  localparam integer AGC_DELAY = 8;
  localparam integer AGC_START = `HHB_REPLAY_LEAD + AGC_MEASURE + AGC_DELAY;

  // token side fields
  localparam integer SIDE_W = KIND_W + TAG_W + 5;
  localparam integer SIDE_KIND = TAG_W + 5;
  localparam integer SIDE_TAG = 5;
  localparam integer SIDE_OVF = 4;
  localparam integer SIDE_PASS1 = 3;
  localparam integer SIDE_EMIT = 2;
  localparam integer SIDE_LOOP = 1;
  localparam integer SIDE_ONTIME = 0;

  // output FIFO entry {pass 1, OVF, kind, data}, an EOB holds the rate offset in the upper data half
  localparam integer OUT_W = 2 + KIND_W + 32;
  localparam integer RES_W = 17;
  localparam integer OUT_DEPTH = 64;
  localparam integer OUT_LEVEL_W = 7;

  // The valid outputs come from flops that valid_rst clears, with no gate from the
  // reset inputs, because those arrive too late for a gate ahead of an output. A
  // valid can therefore be high in the first reset cycle, which both receivers ignore.
  // verilator lint_off UNUSEDSIGNAL
  wire rst_in;
  // verilator lint_on UNUSEDSIGNAL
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

  // burst buffer
  wire rd_en;
  wire [ADDR_W-1:0] rd_addr;
  wire [31:0] rd_data;
  wire [COUNT_W-1:0] free_count;
  wire [COUNT_W-1:0] write_count;
  wire write_ovf;
  wire mark_valid;
  wire mark_ready;
  wire [MARK_W-1:0] mark_data;

  hhb_tim_buf #(
      .ADDR_W(ADDR_W),
      .MARK_W(MARK_W)
  ) u_buf (
      .clk         (clk),
      .rst         (rst),
      .s_smp_tvalid(s_smp_tvalid && port_open),
      .s_smp_tdata (s_smp_tdata),
      .s_smp_tkind (s_smp_tkind),
      .rd_en       (rd_en),
      .rd_addr     (rd_addr),
      .rd_data     (rd_data),
      .free_count  (free_count),
      .write_count (write_count),
      .write_ovf   (write_ovf),
      .m_mark_valid(mark_valid),
      .m_mark_ready(mark_ready),
      .m_mark_data (mark_data),
      .ovf_sample  (ovf_sample)
  );

  // job queue
  wire job_valid;
  wire job_ready;
  wire job_in_ready;
  wire [JOB_W-1:0] job_data;
  // verilator lint_off UNUSEDSIGNAL
  // the level is for the checker only
  wire [2:0] job_level;
  // verilator lint_on UNUSEDSIGNAL

  hhb_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (JOB_DEPTH),
      .LEVEL_W(3)
  ) u_job_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_job_valid && port_open),
      .s_ready(job_in_ready),
      .s_data (s_job_data),
      .m_valid(job_valid),
      .m_ready(job_ready),
      .m_data (job_data),
      .level  (job_level)
  );

  assign s_job_ready = job_in_ready && port_open;

  // read engine
  wire step_valid;
  wire step_ready;
  wire [25:0] step_data;
  wire [OUT_LEVEL_W-1:0] out_level;
  wire out_push;
  wire tok_valid;
  wire [255:0] tok_window;
  wire [15:0] tok_mu;
  wire [SIDE_W-1:0] tok_side;
  wire drop_start;
  wire [15:0] tim_k1;
  wire [15:0] tim_k2;
  wire [15:0] agc_k;
  wire [15:0] agc_target;
  wire [15:0] agc_floor;
  wire [23:0] ratio;
  wire seq_busy;
  wire seq_uw_ready;
  wire seq_job_valid;
  wire loop_idle;

  hhb_tim_seq #(
      .ADDR_W     (ADDR_W),
      .MARK_W     (MARK_W),
      .SIDE_W     (SIDE_W),
      .OUT_LEVEL_W(OUT_LEVEL_W),
      .OUT_DEPTH  (OUT_DEPTH)
  ) u_seq (
      .clk         (clk),
      .rst         (rst),
      .valid_rst   (valid_rst),
      .s_mark_valid(mark_valid),
      .s_mark_ready(mark_ready),
      .s_mark_data (mark_data),
      .write_count (write_count),
      .write_ovf   (write_ovf),
      .free_count  (free_count),
      .rd_en       (rd_en),
      .rd_addr     (rd_addr),
      .rd_data     (rd_data),
      .s_job_valid (job_valid),
      .s_job_ready (job_ready),
      .s_job_data  (job_data),
      .m_job_valid (seq_job_valid),
      .m_job_ready (m_job_ready),
      .m_job_data  (m_job_data),
      .s_uw_valid  (s_uw_valid && port_open),
      .s_uw_ready  (seq_uw_ready),
      .s_uw_found  (s_uw_found),
      .s_uw_pos    (s_uw_pos),
      .s_uw_frac   (s_uw_frac),
      .s_step_valid(step_valid),
      .s_step_ready(step_ready),
      .s_step_data (step_data),
      .out_level   (out_level),
      .out_push    (out_push),
      .loop_idle   (loop_idle),
      .m_tok_valid (tok_valid),
      .m_tok_window(tok_window),
      .m_tok_mu    (tok_mu),
      .m_tok_side  (tok_side),
      .drop_start  (drop_start),
      .tim_k1      (tim_k1),
      .tim_k2      (tim_k2),
      .agc_k       (agc_k),
      .agc_target  (agc_target),
      .agc_floor   (agc_floor),
      .ratio       (ratio),
      .busy        (seq_busy)
  );

  assign s_uw_ready  = seq_uw_ready && port_open;
  assign m_job_valid = seq_job_valid;

  // The token's valid and side are decided late in the issue cycle, so they
  // are registered here and enter the filter one cycle after the window and mu,
  // which are registers of the read engine. The filter is hardened on its own
  // and every input then comes from a flop.
  reg tok_valid_reg;
  reg [SIDE_W-1:0] tok_side_reg;

  always @(posedge clk) begin
    if (rst) begin
      tok_valid_reg <= 1'b0;
    end else begin
      tok_valid_reg <= tok_valid;
    end
    tok_side_reg <= tok_side;
  end

  // interpolator and matched filter
  wire farrow_valid;
  wire mf_valid;
  wire [31:0] mf_data;
  wire [SIDE_W-1:0] mf_side;

  hhb_tim_filter #(
      .SIDE_W  (SIDE_W),
      .KIND_LSB(SIDE_KIND)
  ) u_filter (
      .clk         (clk),
      .rst         (rst),
      .s_tok_window(tok_window),
      .s_tok_mu    (tok_mu),
      .s_tok_valid (tok_valid_reg),
      .s_tok_side  (tok_side_reg),
      .interp_valid(farrow_valid),
      .m_valid     (mf_valid),
      .m_data      (mf_data),
      .m_side      (mf_side)
  );

  wire [KIND_W-1:0] mf_kind = mf_side[SIDE_KIND+:KIND_W];
  wire mf_marker = mf_valid && (mf_kind != `HHB_KIND_DATA);
  wire mf_loop = mf_valid && !mf_marker && mf_side[SIDE_LOOP];

  // timing loop, cleared by every marker
  wire agc_valid;
  wire agc_ontime;
  wire [31:0] agc_data;
  wire agc_busy;
  wire [15:0] rate;
  wire ted_busy;

  hhb_tim_agc #(
      .MEASURE(AGC_MEASURE),
      .DELAY  (AGC_DELAY)
  ) u_agc (
      .clk        (clk),
      .rst        (rst),
      .clear      (mf_marker),
      .s_valid    (mf_loop),
      .s_ontime   (mf_side[SIDE_ONTIME]),
      .s_data     (mf_data),
      .agc_k      (agc_k),
      .target     (agc_target),
      .floor_power(agc_floor),
      .m_valid    (agc_valid),
      .m_ontime   (agc_ontime),
      .m_data     (agc_data),
      .scale_busy (agc_busy)
  );

  // through the prefilter, e_s reads the detector input from symbol s - 2 on
  hhb_tim_ted #(
      .FIRST_SYMBOL(AGC_START + 2)
  ) u_ted (
      .clk         (clk),
      .rst         (rst),
      .clear       (mf_marker),
      .s_valid     (agc_valid),
      .s_ontime    (agc_ontime),
      .s_data      (agc_data),
      .k1          (tim_k1),
      .k2          (tim_k2),
      .ratio       (ratio),
      .m_step_valid(step_valid),
      .m_step_ready(step_ready),
      .m_step_data (step_data),
      .rate        (rate),
      .rate_busy   (ted_busy)
  );

  assign loop_idle = !agc_busy && !ted_busy;

  // output FIFO
  wire out_valid;
  wire out_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the read engine's credit keeps the FIFO from refusing a beat
  wire out_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [OUT_W-1:0] out_data;
  wire mf_end = mf_valid && (mf_kind == `HHB_KIND_EOB);
  wire [15:0] beat_upper = mf_end ? rate : 16'd0;
  wire [31:0] beat_data = mf_marker ? {beat_upper, mf_side[SIDE_TAG+:TAG_W]} : mf_data;

  assign out_push = mf_marker || (mf_valid && mf_side[SIDE_EMIT]);

  hhb_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .LEVEL_W(OUT_LEVEL_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst    (valid_rst),
      .s_valid(out_push),
      .s_ready(out_in_ready),
      .s_data ({mf_side[SIDE_PASS1], mf_side[SIDE_OVF], mf_kind, beat_data}),
      .m_valid(out_valid),
      .m_ready(out_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  // pass-1 beats and the EOP still queued when the answer arrives are dropped
  reg drop_reg;
  reg offered_reg;
  wire head_pass1 = out_data[OUT_W-1];
  wire head_ovf = out_data[OUT_W-2];
  wire [KIND_W-1:0] head_kind = out_data[32+:KIND_W];
  wire head_end = (head_kind == `HHB_KIND_EOB);
  wire head_drop = drop_reg && head_pass1 && !offered_reg;

  // an EOB leaves only when the record register is free
  reg res_valid_reg;
  reg [RES_W-1:0] res_data_reg;
  wire head_hold = head_end && res_valid_reg;
  wire end_take = m_mf_tvalid && m_mf_tready && head_end;

  assign m_mf_tvalid = out_valid && !head_drop && !head_hold;
  assign m_mf_tdata  = head_end ? {16'd0, out_data[15:0]} : out_data[31:0];
  assign m_mf_tkind  = head_kind;
  assign out_ready   = (m_mf_tvalid && m_mf_tready) || (out_valid && head_drop);

  always @(posedge clk) begin
    if (rst) begin
      drop_reg <= 1'b0;
      offered_reg <= 1'b0;
    end else begin
      offered_reg <= m_mf_tvalid && !m_mf_tready;
      if (drop_start) begin
        drop_reg <= 1'b1;
      end else if (out_valid && out_ready && (head_kind != `HHB_KIND_DATA)) begin
        drop_reg <= 1'b0;
      end
    end
  end

  // burst result record
  always @(posedge clk) begin
    if (valid_rst) begin
      res_valid_reg <= 1'b0;
    end else if (end_take) begin
      res_valid_reg <= 1'b1;
    end else if (m_res_ready) begin
      res_valid_reg <= 1'b0;
    end
    if (end_take) begin
      res_data_reg <= {head_ovf, out_data[31:16]};
    end
  end

  assign m_res_valid = res_valid_reg;
  assign m_res_data = res_data_reg;

  // the state is stale until the registered reset has cleared it
  assign busy = !rst && (seq_busy || job_valid || out_valid || tok_valid || farrow_valid ||
      mf_valid || res_valid_reg);

endmodule
