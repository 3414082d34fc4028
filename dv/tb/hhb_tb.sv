`timescale 1ns / 1ps

module hhb_tb;

  parameter integer BUILD = 1;

  localparam real CLK_HALF = 6.25;
  localparam integer RESET_CYCLES = 16;
  localparam integer STREAMS = 18;
  localparam integer MON_IN = 0;
  localparam integer MON_CTL_JOB = 1;
  localparam integer MON_RSMP = 2;
  localparam integer MON_RSMP_JOB = 3;
  localparam integer MON_MF = 4;
  localparam integer MON_TIM_JOB = 5;
  localparam integer MON_UW = 6;
  localparam integer MON_SYM = 7;
  localparam integer MON_ACQ_JOB = 8;
  localparam integer MON_LLR = 9;
  localparam integer MON_TRK_JOB = 10;
  localparam integer MON_CW = 11;
  localparam integer MON_DIL_JOB = 12;
  localparam integer MON_DEC = 13;
  localparam integer MON_DEC_JOB = 14;
  localparam integer MON_OUT = 15;
  localparam integer MON_TIM_RES = 16;
  localparam integer MON_TRK_RES = 17;
  localparam [11:0] CTRL_ADDR = 12'h004;

  reg                      clk;
  reg                      boot_rst_n;
  wire                     rst_n;
  integer                  cycle;
  integer                  timeout;
  integer                  drain;
  integer                  total_errors;
  integer                  i;
  string                   test_name;

  wire                     s_apb_psel;
  wire                     s_apb_penable;
  wire                     s_apb_pwrite;
  wire    [          11:0] s_apb_paddr;
  wire    [          31:0] s_apb_pwdata;
  wire    [           3:0] s_apb_pstrb;
  wire    [           2:0] s_apb_pprot;
  wire                     s_apb_pready;
  wire    [          31:0] s_apb_prdata;
  wire                     s_apb_pslverr;
  wire    [          31:0] s_axis_tdata;
  wire                     s_axis_tvalid;
  wire                     sync;
  wire    [          31:0] m_axis_tdata;
  wire                     m_axis_tvalid;
  wire                     m_axis_tready;
  wire                     m_axis_tlast;
  wire    [          16:0] m_axis_tuser;
  wire                     irq;

  wire                     apb_go;
  wire                     apb_done;
  integer                  apb_errors;
  wire                     src_done;
  integer                  src_errors;
  wire                     src_reset;
  integer                  lines_sent;
  integer                  reset_errors;
  reg                      held_in_reset;
  wire    [          47:0] samples_sent;
  wire    [   STREAMS-1:0] mon_done;
  wire    [32*STREAMS-1:0] mon_errors;
  wire    [32*STREAMS-1:0] mon_beats;
  reg                      check_end;
  reg                      irq_seen;
  reg                      ctl_ready_last;
  integer                  irq_low;
  integer                  random_init;
  integer                  reset_rule_errors;
  integer                  trace;
  reg                      out_open;
  wire                     ldpc_valid;
  wire                     soft_write;
  wire                     last_beat;

  // clock and reset
  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    boot_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    boot_rst_n <= 1'b1;
  end

  // the sample file can hold rst_n low in mid-traffic
  assign rst_n = boot_rst_n && !src_reset;

  // outputs held low from the first edge of rst_n low
  initial begin
    reset_errors = 0;
    out_open     = 1'b0;
  end

  always @(posedge clk) held_in_reset <= (rst_n === 1'b0);

  always @(negedge clk) begin
    if (held_in_reset && rst_n === 1'b0) begin
      if (s_apb_pready !== 1'b0 || m_axis_tvalid !== 1'b0) begin
        if (reset_errors == 0) begin
          $display("ERROR reset: pready %b m_axis_tvalid %b while rst_n is low at %0t",
                   s_apb_pready, m_axis_tvalid, $time);
        end
        reset_errors = reset_errors + 1;
      end
    end
  end

  hhb_top #(
      .BUILD(BUILD)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .sync         (sync),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .irq          (irq)
  );

  hhb_tb_apb u_apb (
      .clk         (clk),
      .rst_n       (rst_n),
      .samples_sent(samples_sent),
      .lines_sent  (lines_sent),
      .irq         (irq),
      .axis_tvalid (m_axis_tvalid),
      .axis_tready (m_axis_tready),
      .axis_tlast  (m_axis_tlast),
      .axis_status (m_axis_tuser[16]),
      .psel        (s_apb_psel),
      .penable     (s_apb_penable),
      .pwrite      (s_apb_pwrite),
      .paddr       (s_apb_paddr),
      .pwdata      (s_apb_pwdata),
      .pstrb       (s_apb_pstrb),
      .pprot       (s_apb_pprot),
      .pready      (s_apb_pready),
      .prdata      (s_apb_prdata),
      .pslverr     (s_apb_pslverr),
      .go          (apb_go),
      .done        (apb_done),
      .errors      (apb_errors)
  );

  hhb_tb_src u_src (
      .clk         (clk),
      .go          (apb_go),
      .tdata       (s_axis_tdata),
      .tvalid      (s_axis_tvalid),
      .sync        (sync),
      .reset       (src_reset),
      .samples_sent(samples_sent),
      .lines_sent  (lines_sent),
      .done        (src_done),
      .errors      (src_errors)
  );

  // the sink sees the write of CTRL.SOFT_RESET and the last word of each record
  assign soft_write = s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready &&
      s_apb_paddr == CTRL_ADDR && s_apb_pwdata[0];
  assign last_beat = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  hhb_tb_sink u_sink (
      .clk       (clk),
      .rst_n     (rst_n),
      .soft_write(soft_write),
      .last_beat (last_beat),
      .tready    (m_axis_tready)
  );

  // a job from hhb_ctl is taken on the readies of the cycle before its offer
  always @(posedge clk) ctl_ready_last <= u_dut.ctl_job_ready && u_dut.rsmp_job_ready;

  // boundary monitors, which ignore the random or unknown outputs of a design held in reset
  hhb_tb_mon #(
      .W   (35),
      .NAME("in"),
      .OPTIONAL(1)
  ) u_mon_in (
      .clk(clk),
      .valid(u_dut.in_tvalid | u_dut.in_sob | u_dut.in_eob),
      .ready(rst_n),
      .kind(3'd0),
      .data({
        u_dut.in_eob, u_dut.in_sob, u_dut.in_tvalid, u_dut.in_tvalid ? u_dut.in_tdata : 32'd0
      }),
      .done(mon_done[MON_IN]),
      .errors(mon_errors[32*MON_IN+:32]),
      .beats(mon_beats[32*MON_IN+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (640),
      .NAME("ctl_job"),
      .OPTIONAL(1)
  ) u_mon_ctl_job (
      .clk   (clk),
      .valid (u_dut.ctl_job_valid),
      .ready (rst_n && ctl_ready_last),
      .kind  (3'd0),
      .data  (u_dut.ctl_job_data),
      .done  (mon_done[MON_CTL_JOB]),
      .errors(mon_errors[32*MON_CTL_JOB+:32]),
      .beats (mon_beats[32*MON_CTL_JOB+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (32),
      .NAME("rsmp"),
      .OPTIONAL(1)
  ) u_mon_rsmp (
      .clk   (clk),
      .valid (u_dut.rsmp_tvalid),
      .ready (rst_n),
      .kind  (u_dut.rsmp_tkind),
      .data  (u_dut.rsmp_tdata),
      .done  (mon_done[MON_RSMP]),
      .errors(mon_errors[32*MON_RSMP+:32]),
      .beats (mon_beats[32*MON_RSMP+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (640),
      .NAME("rsmp_job"),
      .OPTIONAL(1)
  ) u_mon_rsmp_job (
      .clk   (clk),
      .valid (u_dut.rsmp_job_valid),
      .ready (rst_n && u_dut.rsmp_job_ready),
      .kind  (3'd0),
      .data  (u_dut.rsmp_job_data),
      .done  (mon_done[MON_RSMP_JOB]),
      .errors(mon_errors[32*MON_RSMP_JOB+:32]),
      .beats (mon_beats[32*MON_RSMP_JOB+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (32),
      .NAME("mf"),
      .OPTIONAL(1)
  ) u_mon_mf (
      .clk   (clk),
      .valid (u_dut.mf_tvalid),
      .ready (rst_n && u_dut.mf_tready),
      .kind  (u_dut.mf_tkind),
      .data  (u_dut.mf_tdata),
      .done  (mon_done[MON_MF]),
      .errors(mon_errors[32*MON_MF+:32]),
      .beats (mon_beats[32*MON_MF+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (640),
      .NAME("tim_job"),
      .OPTIONAL(1)
  ) u_mon_tim_job (
      .clk   (clk),
      .valid (u_dut.tim_job_valid),
      .ready (rst_n && u_dut.tim_job_ready),
      .kind  (3'd0),
      .data  (u_dut.tim_job_data),
      .done  (mon_done[MON_TIM_JOB]),
      .errors(mon_errors[32*MON_TIM_JOB+:32]),
      .beats (mon_beats[32*MON_TIM_JOB+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (17),
      .NAME("tim_res"),
      .OPTIONAL(1)
  ) u_mon_tim_res (
      .clk   (clk),
      .valid (u_dut.tim_res_valid),
      .ready (rst_n && u_dut.tim_res_ready),
      .kind  (3'd0),
      .data  (u_dut.tim_res_data),
      .done  (mon_done[MON_TIM_RES]),
      .errors(mon_errors[32*MON_TIM_RES+:32]),
      .beats (mon_beats[32*MON_TIM_RES+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (33),
      .NAME("uw"),
      .OPTIONAL(1)
  ) u_mon_uw (
      .clk   (clk),
      .valid (u_dut.uw_valid),
      .ready (rst_n && u_dut.uw_ready),
      .kind  (3'd0),
      .data  ({u_dut.uw_found, u_dut.uw_pos, u_dut.uw_frac}),
      .done  (mon_done[MON_UW]),
      .errors(mon_errors[32*MON_UW+:32]),
      .beats (mon_beats[32*MON_UW+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (32),
      .NAME("sym"),
      .OPTIONAL(1)
  ) u_mon_sym (
      .clk   (clk),
      .valid (u_dut.sym_tvalid),
      .ready (rst_n && u_dut.sym_tready),
      .kind  (u_dut.sym_tkind),
      .data  (u_dut.sym_tdata),
      .done  (mon_done[MON_SYM]),
      .errors(mon_errors[32*MON_SYM+:32]),
      .beats (mon_beats[32*MON_SYM+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (640),
      .NAME("acq_job"),
      .OPTIONAL(1)
  ) u_mon_acq_job (
      .clk   (clk),
      .valid (u_dut.acq_job_valid),
      .ready (rst_n && u_dut.acq_job_ready),
      .kind  (3'd0),
      .data  (u_dut.acq_job_data),
      .done  (mon_done[MON_ACQ_JOB]),
      .errors(mon_errors[32*MON_ACQ_JOB+:32]),
      .beats (mon_beats[32*MON_ACQ_JOB+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (24),
      .NAME("llr"),
      .OPTIONAL(1)
  ) u_mon_llr (
      .clk   (clk),
      .valid (u_dut.llr_tvalid),
      .ready (rst_n && u_dut.llr_tready),
      .kind  (u_dut.llr_tkind),
      .data  (u_dut.llr_tdata),
      .done  (mon_done[MON_LLR]),
      .errors(mon_errors[32*MON_LLR+:32]),
      .beats (mon_beats[32*MON_LLR+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (640),
      .NAME("trk_job"),
      .OPTIONAL(1)
  ) u_mon_trk_job (
      .clk   (clk),
      .valid (u_dut.trk_job_valid),
      .ready (rst_n && u_dut.trk_job_ready),
      .kind  (3'd0),
      .data  (u_dut.trk_job_data),
      .done  (mon_done[MON_TRK_JOB]),
      .errors(mon_errors[32*MON_TRK_JOB+:32]),
      .beats (mon_beats[32*MON_TRK_JOB+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (17),
      .NAME("trk_res"),
      .OPTIONAL(1)
  ) u_mon_trk_res (
      .clk   (clk),
      .valid (u_dut.trk_res_valid),
      .ready (rst_n && u_dut.trk_res_ready),
      .kind  (3'd0),
      .data  (u_dut.trk_res_data),
      .done  (mon_done[MON_TRK_RES]),
      .errors(mon_errors[32*MON_TRK_RES+:32]),
      .beats (mon_beats[32*MON_TRK_RES+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (768),
      .NAME("cw"),
      .OPTIONAL(1)
  ) u_mon_cw (
      .clk   (clk),
      .valid (u_dut.cw_tvalid),
      .ready (rst_n && u_dut.cw_tready),
      .kind  (u_dut.cw_tkind),
      .data  (u_dut.cw_tdata),
      .done  (mon_done[MON_CW]),
      .errors(mon_errors[32*MON_CW+:32]),
      .beats (mon_beats[32*MON_CW+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (640),
      .NAME("dil_job"),
      .OPTIONAL(1)
  ) u_mon_dil_job (
      .clk   (clk),
      .valid (u_dut.dil_job_valid),
      .ready (rst_n && u_dut.dil_job_ready),
      .kind  (3'd0),
      .data  (u_dut.dil_job_data),
      .done  (mon_done[MON_DIL_JOB]),
      .errors(mon_errors[32*MON_DIL_JOB+:32]),
      .beats (mon_beats[32*MON_DIL_JOB+:32]),
      .check_end(check_end)
  );

  hhb_tb_mon #(
      .W   (50),
      .NAME("out"),
      .OPTIONAL(1),
      .ABORT(1)
  ) u_mon_out (
      .clk   (clk),
      .valid (m_axis_tvalid),
      .ready (rst_n && m_axis_tready),
      .kind  (3'd0),
      .data  ({m_axis_tuser, m_axis_tlast, m_axis_tdata}),
      .done  (mon_done[MON_OUT]),
      .errors(mon_errors[32*MON_OUT+:32]),
      .beats (mon_beats[32*MON_OUT+:32]),
      .check_end(check_end)
  );

  generate
    if (BUILD == 1) begin : g_hub
      hhb_tb_mon #(
          .W   (128),
          .NAME("dec"),
          .OPTIONAL(1)
      ) u_mon_dec (
          .clk   (clk),
          .valid (u_dut.dec_tvalid),
          .ready (rst_n && u_dut.dec_tready),
          .kind  (u_dut.dec_tkind),
          .data  (u_dut.dec_tdata),
          .done  (mon_done[MON_DEC]),
          .errors(mon_errors[32*MON_DEC+:32]),
          .beats (mon_beats[32*MON_DEC+:32]),
          .check_end(check_end)
      );

      hhb_tb_mon #(
          .W   (640),
          .NAME("dec_job"),
          .OPTIONAL(1)
      ) u_mon_dec_job (
          .clk   (clk),
          .valid (u_dut.dec_job_valid),
          .ready (rst_n && u_dut.dec_job_ready),
          .kind  (3'd0),
          .data  (u_dut.dec_job_data),
          .done  (mon_done[MON_DEC_JOB]),
          .errors(mon_errors[32*MON_DEC_JOB+:32]),
          .beats (mon_beats[32*MON_DEC_JOB+:32]),
          .check_end(check_end)
      );

      assign ldpc_valid = u_dut.dec_tvalid | u_dut.dec_job_valid;

      always @(negedge clk) begin
        if (trace != 0 && rst_n === 1'b1 && u_dut.dec_tvalid && u_dut.dec_tready &&
            u_dut.dec_tkind != 3'd0) begin
          $display("trace dec kind %0d tag %h cycle %0d sample %0d", u_dut.dec_tkind,
                   u_dut.dec_tdata[15:0], cycle, samples_sent);
        end
      end

    end else begin : g_soft
      assign ldpc_valid = 1'b0;
      assign mon_done[MON_DEC] = 1'b1;
      assign mon_errors[32*MON_DEC+:32] = 32'd0;
      assign mon_beats[32*MON_DEC+:32] = 32'd0;
      assign mon_done[MON_DEC_JOB] = 1'b1;
      assign mon_errors[32*MON_DEC_JOB+:32] = 32'd0;
      assign mon_beats[32*MON_DEC_JOB+:32] = 32'd0;
    end
  endgenerate

  // port rules of the reset chapters, with the soft reset rebuilt from the APB
  hhb_tb_reset #(
      .BUILD(BUILD)
  ) u_reset (
      .clk           (clk),
      .rst_n         (rst_n),
      .check_end     (check_end),
      .apb_psel      (s_apb_psel),
      .apb_penable   (s_apb_penable),
      .apb_pwrite    (s_apb_pwrite),
      .apb_paddr     (s_apb_paddr),
      .apb_pwdata    (s_apb_pwdata),
      .apb_pready    (s_apb_pready),
      .irq           (irq),
      .axis_tvalid   (m_axis_tvalid),
      .axis_tready   (m_axis_tready),
      .axis_tlast    (m_axis_tlast),
      .axis_tuser    (m_axis_tuser),
      .axis_tdata    (m_axis_tdata),
      .ctl_valid     (u_dut.in_tvalid | u_dut.in_sob | u_dut.in_eob | u_dut.ctl_job_valid),
      .rsmp_job_ready(u_dut.ctl_job_ready),
      .rsmp_valid    (u_dut.rsmp_tvalid | u_dut.rsmp_job_valid),
      .tim_ready     (u_dut.rsmp_job_ready | u_dut.uw_ready),
      .tim_valid     (u_dut.mf_tvalid | u_dut.tim_res_valid),
      .acq_ready     (u_dut.mf_tready | u_dut.tim_job_ready),
      .acq_valid     (u_dut.acq_job_valid | u_dut.uw_valid | u_dut.sym_tvalid),
      .trk_ready     (u_dut.sym_tready | u_dut.acq_job_ready),
      .trk_valid     (u_dut.llr_tvalid | u_dut.trk_job_valid | u_dut.trk_res_valid),
      .dil_ready     (u_dut.llr_tready | u_dut.trk_job_ready),
      .dil_valid     (u_dut.cw_tvalid | u_dut.dil_job_valid),
      .ldpc_ready    (BUILD == 1 ? (u_dut.cw_tready | u_dut.dil_job_ready) : 1'b0),
      .ldpc_valid    (ldpc_valid),
      .errors        (reset_rule_errors)
  );

  // with +trace=1, every job taken from hhb_ctl and the markers of every stream behind hhb_tim,
  // in cycles and input samples
  initial if (!$value$plusargs("trace=%d", trace)) trace = 0;

  always @(negedge clk) begin
    if (trace != 0 && rst_n === 1'b1) begin
      if (u_dut.ctl_job_valid && ctl_ready_last) begin
        $display("trace job %0d cycle %0d sample %0d", mon_beats[32*MON_CTL_JOB+:32], cycle,
                 samples_sent);
      end
      if (u_dut.mf_tvalid && u_dut.mf_tready && u_dut.mf_tkind != 3'd0) begin
        $display("trace mf kind %0d tag %h cycle %0d sample %0d", u_dut.mf_tkind,
                 u_dut.mf_tdata[15:0], cycle, samples_sent);
      end
      if (u_dut.sym_tvalid && u_dut.sym_tready && u_dut.sym_tkind != 3'd0) begin
        $display("trace sym kind %0d tag %h cycle %0d sample %0d", u_dut.sym_tkind,
                 u_dut.sym_tdata[15:0], cycle, samples_sent);
      end
      if (u_dut.llr_tvalid && u_dut.llr_tready && u_dut.llr_tkind != 3'd0) begin
        $display("trace llr kind %0d tag %h cycle %0d sample %0d", u_dut.llr_tkind,
                 u_dut.llr_tdata[15:0], cycle, samples_sent);
      end
      if (u_dut.cw_tvalid && u_dut.cw_tready && u_dut.cw_tkind != 3'd0) begin
        $display("trace cw kind %0d tag %h cycle %0d sample %0d", u_dut.cw_tkind,
                 u_dut.cw_tdata[15:0], cycle, samples_sent);
      end
      if (m_axis_tvalid && m_axis_tready && (m_axis_tlast || !out_open)) begin
        $display("trace out %s tag %h cycle %0d sample %0d", m_axis_tlast ? "last" : "first",
                 m_axis_tuser[15:0], cycle, samples_sent);
      end
      if (m_axis_tvalid && m_axis_tready) out_open = !m_axis_tlast;
    end
  end

  // interrupts stay low unless the case enables them
  initial begin
    irq_seen = 1'b0;
    if (!$value$plusargs("irq_low=%d", irq_low)) irq_low = 1;
  end

  always @(posedge clk) begin
    if (irq === 1'b1 && rst_n === 1'b1 && !held_in_reset) irq_seen <= 1'b1;
  end

  // finish on completion or time-out
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "hhb_tb";
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2000000;
    if (!$value$plusargs("drain=%d", drain)) drain = 2000;
    cycle = 0;
    check_end = 1'b0;
    @(posedge clk);
    while (!(apb_done && src_done && &mon_done) && cycle < timeout) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    total_errors = 0;
    if (cycle >= timeout) begin
      $display("ERROR watchdog: no completion after %0d cycles", timeout);
      total_errors = total_errors + 1;
    end else begin
      repeat (drain) @(posedge clk);
    end
    check_end = 1'b1;
    @(posedge clk);
    for (i = 0; i < STREAMS; i = i + 1) begin
      total_errors = total_errors + mon_errors[32*i+:32];
      $display("stream %0d: %0d beats", i, mon_beats[32*i+:32]);
    end
    // a case that asks for random flops fails when the simulator was not told to make them
    if (!$value$plusargs("random_init=%d", random_init)) random_init = 0;
    if (random_init != 0 && !$test$plusargs("verilator+rand+reset+2")) begin
      $display("ERROR random_init: the simulator was not started with +verilator+rand+reset+2");
      total_errors = total_errors + 1;
    end
    if (irq_seen && irq_low != 0) begin
      $display("ERROR irq: asserted although no interrupt is enabled");
      total_errors = total_errors + 1;
    end
    total_errors = total_errors + apb_errors + src_errors + reset_errors + reset_rule_errors;
    if (total_errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule
