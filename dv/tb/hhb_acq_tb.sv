`timescale 1ns / 1ps

`include "hhb_defs.vh"

module hhb_acq_tb;

  localparam real CLK_HALF = 6.25;
  localparam integer RESET_CYCLES = 8;
  localparam integer JOB_IN_W = `HHB_TIM_JOB_W;
  localparam integer JOB_W = `HHB_ACQ_JOB_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer IQ_W = `HHB_IQ_W;
  localparam integer UW_W = 33;
  localparam integer MONITORS = 3;

  reg                    clk;
  reg                    rst_n;
  reg                    soft_rst;
  integer                cycle;
  integer                timeout;
  integer                drain;
  integer                ready_pct;
  integer                valid_pct;
  integer                seed;
  integer                total_errors;
  integer                answers;
  string                 dir;
  string                 test_name;

  // dut ports
  reg                    s_mf_tvalid;
  wire                   s_mf_tready;
  reg     [    IQ_W-1:0] s_mf_tdata;
  reg     [  KIND_W-1:0] s_mf_tkind;
  reg                    s_job_valid;
  wire                   s_job_ready;
  reg     [JOB_IN_W-1:0] s_job_data;
  wire                   m_job_valid;
  reg                    m_job_ready;
  wire    [   JOB_W-1:0] m_job_data;
  wire                   m_uw_valid;
  reg                    m_uw_ready;
  wire                   m_uw_found;
  wire    [        15:0] m_uw_pos;
  wire    [        15:0] m_uw_frac;
  wire                   m_sym_tvalid;
  reg                    m_sym_tready;
  wire    [    IQ_W-1:0] m_sym_tdata;
  wire    [  KIND_W-1:0] m_sym_tkind;
  wire                   busy;

  reg                    mf_done;
  reg                    job_done;
  reg                    check_end;
  wire    [MONITORS-1:0] mon_done;
  wire    [        31:0] uw_errors;
  wire    [        31:0] sym_errors;
  wire    [        31:0] job_errors;
  wire    [        31:0] uw_beats;
  wire    [        31:0] sym_beats;
  wire    [        31:0] job_beats;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  hhb_acq u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_mf_tvalid (s_mf_tvalid),
      .s_mf_tready (s_mf_tready),
      .s_mf_tdata  (s_mf_tdata),
      .s_mf_tkind  (s_mf_tkind),
      .s_job_valid (s_job_valid),
      .s_job_ready (s_job_ready),
      .s_job_data  (s_job_data),
      .m_job_valid (m_job_valid),
      .m_job_ready (m_job_ready),
      .m_job_data  (m_job_data),
      .m_uw_valid  (m_uw_valid),
      .m_uw_ready  (m_uw_ready),
      .m_uw_found  (m_uw_found),
      .m_uw_pos    (m_uw_pos),
      .m_uw_frac   (m_uw_frac),
      .m_sym_tvalid(m_sym_tvalid),
      .m_sym_tready(m_sym_tready),
      .m_sym_tdata (m_sym_tdata),
      .m_sym_tkind (m_sym_tkind),
      .busy        (busy)
  );

  hhb_tb_mon #(
      .W   (UW_W),
      .NAME("uw")
  ) u_mon_uw (
      .clk      (clk),
      .valid    (m_uw_valid),
      .ready    (m_uw_ready),
      .kind     (3'd0),
      .data     ({m_uw_found, m_uw_pos, m_uw_frac}),
      .check_end(check_end),
      .done     (mon_done[0]),
      .errors   (uw_errors),
      .beats    (uw_beats)
  );

  hhb_tb_mon #(
      .W   (IQ_W),
      .NAME("sym")
  ) u_mon_sym (
      .clk      (clk),
      .valid    (m_sym_tvalid),
      .ready    (m_sym_tready),
      .kind     (m_sym_tkind),
      .data     (m_sym_tdata),
      .check_end(check_end),
      .done     (mon_done[1]),
      .errors   (sym_errors),
      .beats    (sym_beats)
  );

  hhb_tb_mon #(
      .W   (JOB_W),
      .NAME("acq_job")
  ) u_mon_job (
      .clk      (clk),
      .valid    (m_job_valid),
      .ready    (m_job_ready),
      .kind     (3'd0),
      .data     (m_job_data),
      .check_end(check_end),
      .done     (mon_done[2]),
      .errors   (job_errors),
      .beats    (job_beats)
  );

  // settings and reset
  initial begin
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "hhb_acq_tb";
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2000000;
    if (!$value$plusargs("drain=%d", drain)) drain = 200;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("valid=%d", valid_pct)) valid_pct = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = $urandom(seed);
    rst_n    = 1'b0;
    soft_rst = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // random ready on the three outputs
  initial begin
    m_uw_ready   = 1'b0;
    m_sym_tready = 1'b0;
    m_job_ready  = 1'b0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      m_uw_ready   <= ($urandom % 100) < ready_pct;
      m_sym_tready <= ($urandom % 100) < ready_pct;
      m_job_ready  <= ($urandom % 100) < ready_pct;
    end
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) answers <= 0;
    else if (m_uw_valid === 1'b1 && m_uw_ready === 1'b1) answers <= answers + 1;
  end

  // matched stream: each line is mode, answer count, kind, data; mode 0 waits
  // for that many answers, mode 1 is a pass-1 beat that is sent only while the
  // answer is outstanding, because the timing unit stops pass 1 on the answer
  integer mf_fd;
  integer mf_count;
  integer mf_mode;
  integer mf_need;
  integer mf_sent;
  reg mf_taken;
  reg [KIND_W-1:0] mf_kind;
  reg [IQ_W-1:0] mf_data;

  initial begin
    s_mf_tvalid = 1'b0;
    s_mf_tdata  = {IQ_W{1'b0}};
    s_mf_tkind  = `HHB_KIND_DATA;
    mf_done     = 1'b0;
    mf_sent     = 0;
    mf_need     = 0;
    mf_taken    = 1'b0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    mf_fd = $fopen({dir, "/acq_mf_in.txt"}, "r");
    if (mf_fd == 0) begin
      $display("ERROR acq_mf_in: cannot open %s/acq_mf_in.txt", dir);
      mf_done = 1'b1;
    end else begin
      while (rst_n !== 1'b1) @(posedge clk);
      mf_count = $fscanf(mf_fd, "%h %h %h %h\n", mf_mode, mf_need, mf_kind, mf_data);
      while (mf_count == 4) begin
        @(negedge clk);
        if (mf_taken) s_mf_tvalid = 1'b0;
        mf_taken = 1'b0;
        if (s_mf_tvalid !== 1'b1) begin
          // optional pass-1 beats end once the answer has been taken
          while (mf_count == 4 && mf_mode == 1 && answers >= mf_need)
          mf_count = $fscanf(mf_fd, "%h %h %h %h\n", mf_mode, mf_need, mf_kind, mf_data);
          if (mf_count == 4 && (mf_mode == 1 || answers >= mf_need)
              && ($urandom % 100) < valid_pct) begin
            s_mf_tvalid = 1'b1;
            s_mf_tkind  = mf_kind;
            s_mf_tdata  = mf_data;
          end
        end
        #1;
        if (s_mf_tvalid === 1'b1 && s_mf_tready === 1'b1) begin
          mf_taken = 1'b1;
          mf_sent  = mf_sent + 1;
          mf_count = $fscanf(mf_fd, "%h %h %h %h\n", mf_mode, mf_need, mf_kind, mf_data);
        end
      end
      @(negedge clk);
      s_mf_tvalid = 1'b0;
      mf_done = 1'b1;
    end
  end

  // jobs from the timing unit, offered as early as the unit takes them
  integer job_fd;
  integer job_count;
  // verilator lint_off UNUSEDSIGNAL
  // the kind column of the job file is always DATA
  reg [KIND_W-1:0] job_kind;
  // verilator lint_on UNUSEDSIGNAL
  reg [JOB_IN_W-1:0] job_word;

  initial begin
    s_job_valid = 1'b0;
    s_job_data  = {JOB_IN_W{1'b0}};
    job_done    = 1'b0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    job_fd = $fopen({dir, "/acq_job_in.txt"}, "r");
    if (job_fd == 0) begin
      $display("ERROR acq_job_in: cannot open %s/acq_job_in.txt", dir);
      job_done = 1'b1;
    end else begin
      while (rst_n !== 1'b1) @(posedge clk);
      job_count = $fscanf(job_fd, "%h %h\n", job_kind, job_word);
      while (job_count == 2) begin
        @(negedge clk);
        s_job_valid = 1'b1;
        s_job_data  = job_word;
        #1;
        while (s_job_ready !== 1'b1) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        s_job_valid = 1'b0;
        job_count   = $fscanf(job_fd, "%h %h\n", job_kind, job_word);
      end
      job_done = 1'b1;
    end
  end

  // finish on completion or time-out
  initial begin
    check_end = 1'b0;
    cycle     = 0;
    while (rst_n !== 1'b1) @(posedge clk);
    while (!(mf_done && job_done && &mon_done) && cycle < timeout) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    total_errors = 0;
    if (cycle >= timeout) begin
      $display("ERROR watchdog: no completion after %0d cycles (%0d answers, %0d symbols)",
               timeout, uw_beats, sym_beats);
      $display("  %0d input beats taken, waiting for %0d answers, valid %b ready %b", mf_sent,
               mf_need, s_mf_tvalid, s_mf_tready);
      $display("  job valid %b ready %b, m_job_valid %b m_uw_valid %b m_sym_tvalid %b busy %b",
               s_job_valid, s_job_ready, m_job_valid, m_uw_valid, m_sym_tvalid, busy);
      total_errors = total_errors + 1;
    end else begin
      repeat (drain) @(posedge clk);
    end
    check_end = 1'b1;
    @(posedge clk);
    total_errors = total_errors + uw_errors + sym_errors + job_errors;
    if (total_errors == 0) begin
      $display("PASS %s: %0d answers, %0d symbol beats, %0d jobs, %0d cycles", test_name, uw_beats,
               sym_beats, job_beats, cycle);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule
