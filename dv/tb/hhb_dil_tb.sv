`timescale 1ns / 1ps

`include "hhb_defs.vh"

module hhb_dil_tb;

  localparam real CLK_HALF = 6.25;
  localparam integer RESET_CYCLES = 8;
  localparam integer JOB_IN_W = `HHB_TRK_JOB_W;
  localparam integer JOB_W = `HHB_DIL_JOB_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer LLR_BEAT_W = `HHB_LLR_BEAT_W;
  localparam integer CW_BEAT_W = `HHB_CW_BEAT_W;

  reg                      clk;
  reg                      rst_n;
  reg                      soft_rst;
  integer                  cycle;
  integer                  timeout;
  integer                  drain;
  integer                  ready_pct;
  integer                  stall_every;
  integer                  stall_len;
  integer                  seed;
  integer                  total_errors;
  string                   dir;
  string                   test_name;

  // dut ports
  reg                      s_llr_tvalid;
  wire                     s_llr_tready;
  reg     [LLR_BEAT_W-1:0] s_llr_tdata;
  reg     [    KIND_W-1:0] s_llr_tkind;
  reg                      s_job_valid;
  wire                     s_job_ready;
  reg     [  JOB_IN_W-1:0] s_job_data;
  wire                     m_job_valid;
  reg                      m_job_ready;
  wire    [     JOB_W-1:0] m_job_data;
  wire                     m_cw_tvalid;
  reg                      m_cw_tready;
  wire    [ CW_BEAT_W-1:0] m_cw_tdata;
  wire    [    KIND_W-1:0] m_cw_tkind;
  wire                     busy;

  // completion flags
  reg                      llr_done;
  reg                      job_done;
  wire                     cw_mon_done;
  wire    [          31:0] cw_mon_errors;
  wire    [          31:0] cw_mon_beats;
  wire                     job_mon_done;
  wire    [          31:0] job_mon_errors;
  wire    [          31:0] job_mon_beats;
  reg                      check_end;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  hhb_dil u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_llr_tvalid(s_llr_tvalid),
      .s_llr_tready(s_llr_tready),
      .s_llr_tdata (s_llr_tdata),
      .s_llr_tkind (s_llr_tkind),
      .s_job_valid (s_job_valid),
      .s_job_ready (s_job_ready),
      .s_job_data  (s_job_data),
      .m_job_valid (m_job_valid),
      .m_job_ready (m_job_ready),
      .m_job_data  (m_job_data),
      .m_cw_tvalid (m_cw_tvalid),
      .m_cw_tready (m_cw_tready),
      .m_cw_tdata  (m_cw_tdata),
      .m_cw_tkind  (m_cw_tkind),
      .busy        (busy)
  );

  hhb_tb_mon #(
      .W   (CW_BEAT_W),
      .NAME("cw")
  ) u_mon_cw (
      .clk      (clk),
      .valid    (m_cw_tvalid),
      .ready    (m_cw_tready),
      .kind     (m_cw_tkind),
      .data     (m_cw_tdata),
      .check_end(check_end),
      .done     (cw_mon_done),
      .errors   (cw_mon_errors),
      .beats    (cw_mon_beats)
  );

  hhb_tb_mon #(
      .W   (JOB_W),
      .NAME("dil_job")
  ) u_mon_job (
      .clk      (clk),
      .valid    (m_job_valid),
      .ready    (m_job_ready),
      .kind     (3'd0),
      .data     (m_job_data),
      .check_end(check_end),
      .done     (job_mon_done),
      .errors   (job_mon_errors),
      .beats    (job_mon_beats)
  );

  // settings and reset
  initial begin
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "hhb_dil_tb";
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2000000;
    if (!$value$plusargs("drain=%d", drain)) drain = 2000;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("stall_every=%d", stall_every)) stall_every = 0;
    if (!$value$plusargs("stall_len=%d", stall_len)) stall_len = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed     = $urandom(seed);
    rst_n    = 1'b0;
    soft_rst = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // random ready on both outputs, low throughout a periodic stall
  integer ready_cycle;

  initial begin
    m_cw_tready = 1'b0;
    m_job_ready = 1'b0;
    ready_cycle = 0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      ready_cycle = ready_cycle + 1;
      if (stall_every > 0 && (ready_cycle % stall_every) < stall_len) begin
        m_cw_tready <= 1'b0;
        m_job_ready <= 1'b0;
      end else begin
        m_cw_tready <= ($urandom % 100) < ready_pct;
        m_job_ready <= ($urandom % 100) < ready_pct;
      end
    end
  end

  // handshake drivers change their outputs on the falling edge and see a
  // transfer from the ready level there, which is free of scheduling races
  // between simulators

  // LLR stream: each line is idle cycles, kind and data
  integer llr_fd;
  integer llr_count;
  integer llr_gap;
  integer llr_beats;
  reg [KIND_W-1:0] llr_kind;
  reg [LLR_BEAT_W-1:0] llr_data;

  initial begin
    s_llr_tvalid = 1'b0;
    s_llr_tdata  = {LLR_BEAT_W{1'b0}};
    s_llr_tkind  = `HHB_KIND_DATA;
    llr_done     = 1'b0;
    llr_beats    = 0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    llr_fd = $fopen({dir, "/dil_in.txt"}, "r");
    if (llr_fd == 0) begin
      $display("ERROR dil_in: cannot open %s/dil_in.txt", dir);
      llr_done = 1'b1;
    end else begin
      while (rst_n !== 1'b1) @(posedge clk);
      repeat (4) @(posedge clk);
      @(negedge clk);
      llr_count = $fscanf(llr_fd, "%h %h %h\n", llr_gap, llr_kind, llr_data);
      while (llr_count == 3) begin
        if (llr_gap != 0) begin
          s_llr_tvalid = 1'b0;
          repeat (llr_gap) @(negedge clk);
        end
        s_llr_tvalid = 1'b1;
        s_llr_tkind  = llr_kind;
        s_llr_tdata  = llr_data;
        #1;
        while (s_llr_tready !== 1'b1) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        llr_beats = llr_beats + 1;
        llr_count = $fscanf(llr_fd, "%h %h %h\n", llr_gap, llr_kind, llr_data);
      end
      s_llr_tvalid = 1'b0;
      llr_done = 1'b1;
    end
  end

  // jobs, offered as early as the unit takes them
  integer job_fd;
  integer job_count;
  integer job_index;
  reg [JOB_IN_W-1:0] job_word;
  // verilator lint_off UNUSEDSIGNAL
  // the kind column of the job file is always DATA
  reg [KIND_W-1:0] job_kind_in;
  // verilator lint_on UNUSEDSIGNAL

  initial begin
    s_job_valid = 1'b0;
    s_job_data  = {JOB_IN_W{1'b0}};
    job_done    = 1'b0;
    job_index   = 0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    job_fd = $fopen({dir, "/dil_job_in.txt"}, "r");
    if (job_fd == 0) begin
      $display("ERROR dil_job_in: cannot open %s/dil_job_in.txt", dir);
      job_done = 1'b1;
    end else begin
      while (rst_n !== 1'b1) @(posedge clk);
      job_count = $fscanf(job_fd, "%h %h\n", job_kind_in, job_word);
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
        job_index   = job_index + 1;
        job_count   = $fscanf(job_fd, "%h %h\n", job_kind_in, job_word);
      end
      job_done = 1'b1;
    end
  end

  // finish on completion or time-out
  initial begin
    check_end = 1'b0;
    cycle     = 0;
    while (rst_n !== 1'b1) @(posedge clk);
    while (!(llr_done && job_done && cw_mon_done && job_mon_done) && cycle < timeout) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    total_errors = 0;
    if (cycle >= timeout) begin
      $display("ERROR watchdog: no completion after %0d cycles", timeout);
      $display("  %0d input beats, %0d jobs offered, %0d codeword beats, %0d jobs out", llr_beats,
               job_index, cw_mon_beats, job_mon_beats);
      $display("  s_llr_tready %b m_cw_tvalid %b m_job_valid %b busy %b", s_llr_tready,
               m_cw_tvalid, m_job_valid, busy);
      total_errors = total_errors + 1;
    end else begin
      repeat (drain) @(posedge clk);
      if (busy !== 1'b0) begin
        $display("ERROR busy: still set %0d cycles after the last beat", drain);
        total_errors = total_errors + 1;
      end
    end
    check_end = 1'b1;
    @(posedge clk);
    total_errors = total_errors + cw_mon_errors + job_mon_errors;
    if (total_errors == 0) begin
      $display("PASS %s: %0d input beats, %0d codeword beats, %0d jobs, %0d cycles", test_name,
               llr_beats, cw_mon_beats, job_mon_beats, cycle);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule
