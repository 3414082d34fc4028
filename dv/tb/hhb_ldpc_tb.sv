`timescale 1ns / 1ps

// stimulus files are read at the clock edge that consumes a beat
// verilator lint_off BLKSEQ

module hhb_ldpc_tb;

  // the decoder exists in the hub build only
  parameter integer BUILD = 1;

  localparam real CLK_HALF = 6.25;
  localparam integer RESET_CYCLES = 16;
  localparam integer JOB_W = 640;
  localparam integer CW_W = 768;
  localparam integer DEC_W = 128;
  localparam integer KIND_W = 3;
  localparam [KIND_W-1:0] KIND_DATA = 3'd0;
  localparam [KIND_W-1:0] KIND_CWE = 3'd4;
  localparam integer CWE_PASS = 8;

  reg                  clk;
  reg                  rst_n;
  reg                  soft_rst;
  integer              cycle;
  integer              timeout;
  integer              drain;
  integer              valid_pct;
  integer              ready_pct;
  integer              seed;
  integer              dec_hold;
  integer              job_hold;
  integer              soft_rst_at;
  integer              soft_rst_len;
  integer              run_cycle;
  integer              reset_transfers;
  integer              draw;
  string               dir;
  string               test_name;

  reg                  s_cw_tvalid;
  wire                 s_cw_tready;
  reg     [  CW_W-1:0] s_cw_tdata;
  reg     [KIND_W-1:0] s_cw_tkind;
  reg                  s_job_valid;
  wire                 s_job_ready;
  reg     [ JOB_W-1:0] s_job_data;
  wire                 m_job_valid;
  reg                  m_job_ready;
  wire    [ JOB_W-1:0] m_job_data;
  wire                 m_dec_tvalid;
  reg                  m_dec_tready;
  wire    [ DEC_W-1:0] m_dec_tdata;
  wire    [KIND_W-1:0] m_dec_tkind;
  wire                 busy;

  wire                 dec_done;
  wire    [      31:0] dec_errors;
  wire    [      31:0] dec_beats;
  wire                 job_done;
  wire    [      31:0] job_errors;
  wire    [      31:0] job_beats;
  reg                  check_end;

  integer              cw_fd;
  integer              job_fd;
  integer              info_fd;
  integer              count;
  reg                  cw_have;
  reg     [KIND_W-1:0] cw_kind;
  reg     [  CW_W-1:0] cw_data;
  reg                  job_have;
  reg     [ JOB_W-1:0] job_next;
  reg     [ DEC_W-1:0] info_word;
  reg                  frame_bad;
  integer              frames;
  integer              frame_errors;
  integer              syndrome_fails;
  integer              undetected;
  integer              iterations;
  integer              total_errors;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  hhb_ldpc u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_cw_tvalid (s_cw_tvalid),
      .s_cw_tready (s_cw_tready),
      .s_cw_tdata  (s_cw_tdata),
      .s_cw_tkind  (s_cw_tkind),
      .s_job_valid (s_job_valid),
      .s_job_ready (s_job_ready),
      .s_job_data  (s_job_data),
      .m_job_valid (m_job_valid),
      .m_job_ready (m_job_ready),
      .m_job_data  (m_job_data),
      .m_dec_tvalid(m_dec_tvalid),
      .m_dec_tready(m_dec_tready),
      .m_dec_tdata (m_dec_tdata),
      .m_dec_tkind (m_dec_tkind),
      .busy        (busy)
  );

  hhb_tb_mon #(
      .W   (DEC_W),
      .NAME("dec")
  ) u_mon_dec (
      .clk      (clk),
      .valid    (m_dec_tvalid),
      .ready    (m_dec_tready),
      .kind     (m_dec_tkind),
      .data     (m_dec_tdata),
      .check_end(check_end),
      .done     (dec_done),
      .errors   (dec_errors),
      .beats    (dec_beats)
  );

  hhb_tb_mon #(
      .W   (JOB_W),
      .NAME("dec_job")
  ) u_mon_job (
      .clk      (clk),
      .valid    (m_job_valid),
      .ready    (m_job_ready),
      .kind     (3'd0),
      .data     (m_job_data),
      .check_end(check_end),
      .done     (job_done),
      .errors   (job_errors),
      .beats    (job_beats)
  );

  // settings and input files
  initial begin
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "hhb_ldpc_tb";
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 1000000;
    if (!$value$plusargs("drain=%d", drain)) drain = 200;
    if (!$value$plusargs("valid_pct=%d", valid_pct)) valid_pct = 100;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("dec_hold=%d", dec_hold)) dec_hold = 0;
    if (!$value$plusargs("job_hold=%d", job_hold)) job_hold = 0;
    if (!$value$plusargs("soft_rst_at=%d", soft_rst_at)) soft_rst_at = 0;
    if (!$value$plusargs("soft_rst_len=%d", soft_rst_len)) soft_rst_len = 0;
    draw    = $urandom(seed);
    cw_fd   = $fopen({dir, "/cw.txt"}, "r");
    job_fd  = $fopen({dir, "/dil_job.txt"}, "r");
    info_fd = $fopen({dir, "/info.txt"}, "r");
    cw_have = 1'b0;
    job_have = 1'b0;
    if (cw_fd != 0) cw_have = ($fscanf(cw_fd, "%h %h\n", cw_kind, cw_data) == 2);
    if (job_fd != 0) job_have = ($fscanf(job_fd, "%h %h\n", count, job_next) == 2) && count == 0;
  end

  // codeword source with random gaps
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      s_cw_tvalid <= 1'b0;
      s_cw_tdata  <= {CW_W{1'b0}};
      s_cw_tkind  <= KIND_DATA;
    end else begin
      if (s_cw_tvalid && s_cw_tready) begin
        cw_have = ($fscanf(cw_fd, "%h %h\n", cw_kind, cw_data) == 2);
      end
      if (!s_cw_tvalid || s_cw_tready) begin
        s_cw_tvalid <= cw_have && ($urandom % 100 < valid_pct);
        s_cw_tdata  <= cw_data;
        s_cw_tkind  <= cw_kind;
      end
    end
  end

  // job source
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      s_job_valid <= 1'b0;
      s_job_data  <= {JOB_W{1'b0}};
    end else begin
      if (s_job_valid && s_job_ready) begin
        job_have = ($fscanf(job_fd, "%h %h\n", count, job_next) == 2) && count == 0;
      end
      if (!s_job_valid || s_job_ready) begin
        s_job_valid <= job_have;
        s_job_data  <= job_next;
      end
    end
  end

  // cycles since the end of rst_n, for the held outputs and the soft reset
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      run_cycle <= 0;
    end else begin
      run_cycle <= run_cycle + 1;
    end
  end

  // soft reset while the sources offer their first job and beat, so nothing has been taken
  // and the expected streams stay those of the model
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      soft_rst <= 1'b0;
    end else begin
      soft_rst <= (soft_rst_len > 0) && (run_cycle + 1 >= soft_rst_at) &&
          (run_cycle + 1 < soft_rst_at + soft_rst_len);
    end
  end

  // no transfer while either reset is active
  always @(posedge clk) begin
    if ((rst_n !== 1'b1 || soft_rst === 1'b1) &&
        ((s_cw_tvalid && s_cw_tready) || (s_job_valid && s_job_ready) ||
         m_dec_tvalid === 1'b1 || m_job_valid === 1'b1)) begin
      reset_transfers = reset_transfers + 1;
    end
  end

  // random backpressure on both outputs, each held low for a set time first
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      m_dec_tready <= 1'b0;
      m_job_ready  <= 1'b0;
    end else begin
      draw = $urandom % 100;
      m_dec_tready <= (draw < ready_pct) && (run_cycle + 1 >= dec_hold);
      draw = $urandom % 100;
      m_job_ready <= (draw < ready_pct) && (run_cycle + 1 >= job_hold);
    end
  end

  // frame errors against the transmitted information bits
  initial begin
    frames          = 0;
    frame_errors    = 0;
    syndrome_fails  = 0;
    undetected      = 0;
    iterations      = 0;
    frame_bad       = 1'b0;
    reset_transfers = 0;
  end

  always @(posedge clk) begin
    if (m_dec_tvalid === 1'b1 && m_dec_tready === 1'b1 && info_fd != 0) begin
      if (m_dec_tkind == KIND_DATA) begin
        if ($fscanf(info_fd, "%h\n", info_word) != 1) info_word = ~m_dec_tdata;
        if (info_word !== m_dec_tdata) frame_bad = 1'b1;
      end else if (m_dec_tkind == KIND_CWE) begin
        frames     = frames + 1;
        iterations = iterations + {26'd0, m_dec_tdata[5:0]};
        if (frame_bad) frame_errors = frame_errors + 1;
        if (!m_dec_tdata[CWE_PASS]) syndrome_fails = syndrome_fails + 1;
        if (frame_bad && m_dec_tdata[CWE_PASS]) undetected = undetected + 1;
        frame_bad = 1'b0;
      end
    end
  end

  // finish on completion or time-out
  initial begin
    cycle     = 0;
    check_end = 1'b0;
    @(posedge clk);
    while (!(dec_done && job_done) && cycle < timeout) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    total_errors = 0;
    if (BUILD != 1) begin
      $display("ERROR build: the decoder exists in the hub build only");
      total_errors = total_errors + 1;
    end
    // the loop above wakes on the edge of the last job transfer, before busy has updated
    @(negedge clk);
    if (busy !== 1'b0) begin
      $display("ERROR busy: the decoder is still busy after the last beat");
      total_errors = total_errors + 1;
    end
    if (reset_transfers != 0) begin
      $display("ERROR reset: %0d cycles with a port open during reset", reset_transfers);
      total_errors = total_errors + 1;
    end
    if (cw_fd == 0 || job_fd == 0 || info_fd == 0) begin
      $display("ERROR files: cannot open the input vectors in %s", dir);
      total_errors = total_errors + 1;
    end
    if (cycle >= timeout) begin
      $display("ERROR watchdog: no completion after %0d cycles", timeout);
      total_errors = total_errors + 1;
    end else begin
      repeat (drain) @(posedge clk);
    end
    check_end = 1'b1;
    @(posedge clk);
    total_errors = total_errors + dec_errors + job_errors;
    $display(
        "FER frames %0d errors %0d syndrome_fails %0d undetected %0d iterations %0d cycles %0d",
        frames, frame_errors, syndrome_fails, undetected, iterations, cycle);
    $display("beats: decoded %0d, jobs %0d", dec_beats, job_beats);
    if (total_errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule

// verilator lint_on BLKSEQ
