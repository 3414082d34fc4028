`timescale 1ns / 1ps

`include "hhb_defs.vh"

// stimulus and expected files are read at the clock edge that uses a line
// verilator lint_off BLKSEQ

module hhb_ldpc_tb;

  // the decoder exists in the hub build only
  parameter integer BUILD = 1;

  localparam real CLK_HALF = 6.25;
  localparam integer RESET_CYCLES = 16;
  localparam integer JOB_IN_W = `HHB_DIL_JOB_W;
  localparam integer JOB_W = `HHB_DEC_JOB_W;
  localparam integer CW_W = 768;
  localparam integer DEC_W = 128;
  localparam integer KIND_W = 3;
  localparam [KIND_W-1:0] KIND_DATA = 3'd0;
  localparam [KIND_W-1:0] KIND_EOB = 3'd2;
  localparam [KIND_W-1:0] KIND_CWE = 3'd4;
  localparam integer CWE_PASS = 8;

  reg                    clk;
  reg                    power_rst_n;
  reg                    start_soft_rst;
  reg                    mid_rst;
  wire                   rst_n;
  wire                   soft_rst;
  wire                   in_reset;
  reg                    reset_last;
  integer                cycle;
  integer                timeout;
  integer                drain;
  integer                valid_pct;
  integer                ready_pct;
  integer                seed;
  integer                dec_hold;
  integer                job_hold;
  integer                soft_rst_at;
  integer                soft_rst_len;
  integer                run_cycle;
  integer                reset_transfers;
  integer                draw;
  string                 dir;
  string                 test_name;

  // mid-traffic reset
  string                 mid_reset;
  string                 mid_reset_on;
  reg                    mid_soft;
  reg                    mid_hard;
  reg                    mid_on;
  reg                    mid_on_output;
  integer                mid_beat;
  integer                mid_delay;
  integer                mid_len;
  integer                mid_bursts;
  integer                after_hold;
  integer                reset_start;
  integer                reset_end;
  integer                hold_end;
  integer                input_beats;
  integer                output_beats;
  integer                input_at_reset;
  integer                output_at_reset;
  integer                dropped_beats;
  integer                dropped_jobs;
  integer                first_job_after;
  integer                first_beat_after;
  integer                last_input_cycle;
  integer                busy_errors;
  integer                hold_errors;
  reg                    reset_begun;
  reg                    dec_dropped;
  reg                    job_dropped;

  reg                    s_cw_tvalid;
  wire                   s_cw_tready;
  reg     [    CW_W-1:0] s_cw_tdata;
  reg     [  KIND_W-1:0] s_cw_tkind;
  reg                    s_job_valid;
  wire                   s_job_ready;
  reg     [JOB_IN_W-1:0] s_job_data;
  wire                   m_job_valid;
  reg                    m_job_ready;
  wire    [   JOB_W-1:0] m_job_data;
  wire                   m_dec_tvalid;
  reg                    m_dec_tready;
  wire    [   DEC_W-1:0] m_dec_tdata;
  wire    [  KIND_W-1:0] m_dec_tkind;
  wire                   busy;

  // input files
  integer                cw_fd;
  integer                job_fd;
  integer                info_fd;
  integer                count;
  reg                    cw_have;
  reg     [  KIND_W-1:0] cw_kind;
  reg     [    CW_W-1:0] cw_data;
  integer                cw_burst;
  reg                    job_have;
  reg     [JOB_IN_W-1:0] job_next;
  integer                job_index;

  // expected files
  integer                dec_fd;
  integer                dec_job_fd;
  reg                    exp_have;
  reg     [  KIND_W-1:0] exp_kind;
  reg     [   DEC_W-1:0] exp_data;
  integer                exp_burst;
  reg                    exp_job_have;
  reg     [   JOB_W-1:0] exp_job;
  integer                exp_job_index;
  integer                dec_errors;
  integer                dec_beats;
  integer                job_errors;
  integer                job_beats;
  reg                    dec_reported;
  reg                    job_reported;
  wire                   dec_done;
  wire                   job_done;

  reg     [   DEC_W-1:0] info_word;
  reg                    frame_bad;
  integer                frames;
  integer                frame_errors;
  integer                syndrome_fails;
  integer                undetected;
  integer                iterations;
  integer                total_errors;

  assign rst_n    = power_rst_n && !(mid_rst && mid_hard);
  assign soft_rst = start_soft_rst || (mid_rst && mid_soft);
  assign in_reset = !rst_n || soft_rst;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    power_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    power_rst_n <= 1'b1;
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

  // file readers
  task automatic next_cw;
    begin
      if (cw_kind == KIND_EOB) cw_burst = cw_burst + 1;
      cw_have = ($fscanf(cw_fd, "%h %h\n", cw_kind, cw_data) == 2);
    end
  endtask

  task automatic next_job;
    begin
      job_index = job_index + 1;
      job_have  = ($fscanf(job_fd, "%h %h\n", count, job_next) == 2) && count == 0;
    end
  endtask

  // every expected DATA beat has its transmitted information word
  task automatic next_exp;
    begin
      if (exp_kind == KIND_DATA) begin
        if ($fscanf(info_fd, "%h\n", info_word) != 1) info_word = ~exp_data;
      end
      if (exp_kind == KIND_EOB) exp_burst = exp_burst + 1;
      exp_have = ($fscanf(dec_fd, "%h %h\n", exp_kind, exp_data) == 2);
    end
  endtask

  task automatic next_exp_job;
    begin
      exp_job_index = exp_job_index + 1;
      exp_job_have  = ($fscanf(dec_job_fd, "%h %h\n", count, exp_job) == 2) && count == 0;
    end
  endtask

  // settings and files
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
    if (!$value$plusargs("mid_reset=%s", mid_reset)) mid_reset = "none";
    if (!$value$plusargs("mid_reset_on=%s", mid_reset_on)) mid_reset_on = "input";
    if (!$value$plusargs("mid_reset_beat=%d", mid_beat)) mid_beat = 1;
    if (!$value$plusargs("mid_reset_delay=%d", mid_delay)) mid_delay = 0;
    if (!$value$plusargs("mid_reset_len=%d", mid_len)) mid_len = 8;
    if (!$value$plusargs("mid_reset_bursts=%d", mid_bursts)) mid_bursts = 1;
    if (!$value$plusargs("after_hold=%d", after_hold)) after_hold = 0;
    mid_soft      = (mid_reset == "soft");
    mid_hard      = (mid_reset == "rst_n");
    mid_on        = mid_soft || mid_hard;
    mid_on_output = (mid_reset_on == "output");
    mid_rst       = 1'b0;
    draw          = $urandom(seed);

    cw_fd         = $fopen({dir, "/cw.txt"}, "r");
    job_fd        = $fopen({dir, "/dil_job.txt"}, "r");
    info_fd       = $fopen({dir, "/info.txt"}, "r");
    dec_fd        = $fopen({dir, "/dec.txt"}, "r");
    dec_job_fd    = $fopen({dir, "/dec_job.txt"}, "r");
    cw_have       = 1'b0;
    job_have      = 1'b0;
    exp_have      = 1'b0;
    exp_job_have  = 1'b0;
    cw_kind       = KIND_DATA;
    cw_burst      = 0;
    job_index     = 0;
    exp_kind      = KIND_CWE;
    exp_burst     = 0;
    exp_job_index = 0;
    if (cw_fd != 0) cw_have = ($fscanf(cw_fd, "%h %h\n", cw_kind, cw_data) == 2);
    if (job_fd != 0) job_have = ($fscanf(job_fd, "%h %h\n", count, job_next) == 2) && count == 0;
    if (dec_fd != 0) exp_have = ($fscanf(dec_fd, "%h %h\n", exp_kind, exp_data) == 2);
    if (dec_job_fd != 0) begin
      exp_job_have = ($fscanf(dec_job_fd, "%h %h\n", count, exp_job) == 2) && count == 0;
    end
  end

  initial begin
    reset_start      = -1;
    reset_end        = -1;
    hold_end         = -1;
    input_beats      = 0;
    output_beats     = 0;
    input_at_reset   = 0;
    output_at_reset  = 0;
    dropped_beats    = 0;
    dropped_jobs     = 0;
    first_job_after  = -1;
    first_beat_after = -1;
    last_input_cycle = 0;
    busy_errors      = 0;
    hold_errors      = 0;
    reset_begun      = 1'b0;
    dec_dropped      = 1'b0;
    job_dropped      = 1'b0;
  end

  // codeword source with random gaps
  always @(posedge clk) begin
    if (power_rst_n !== 1'b1) begin
      s_cw_tvalid <= 1'b0;
      s_cw_tdata  <= {CW_W{1'b0}};
      s_cw_tkind  <= KIND_DATA;
    end else if (mid_rst) begin
      // offer the first beat after the reset while it is still held, so the unit can take it in
      // the first cycle after
      while (cw_have && cw_burst < mid_bursts) next_cw();
      s_cw_tvalid <= cw_have;
      s_cw_tdata  <= cw_data;
      s_cw_tkind  <= cw_kind;
    end else begin
      if (s_cw_tvalid && s_cw_tready) begin
        next_cw();
      end
      if (!s_cw_tvalid || s_cw_tready) begin
        s_cw_tvalid <= cw_have && ($urandom % 100 < valid_pct) &&
            (reset_begun || !mid_on || cw_burst < mid_bursts);
        s_cw_tdata <= cw_data;
        s_cw_tkind <= cw_kind;
      end
    end
  end

  // job source
  always @(posedge clk) begin
    if (power_rst_n !== 1'b1) begin
      s_job_valid <= 1'b0;
      s_job_data  <= {JOB_IN_W{1'b0}};
    end else if (mid_rst) begin
      while (job_have && job_index < mid_bursts) next_job();
      s_job_valid <= job_have;
      s_job_data  <= job_next;
    end else begin
      if (s_job_valid && s_job_ready) begin
        next_job();
      end
      if (!s_job_valid || s_job_ready) begin
        s_job_valid <= job_have && (reset_begun || !mid_on || job_index < mid_bursts);
        s_job_data  <= job_next;
      end
    end
  end

  // cycles since the end of the power-on reset
  always @(posedge clk) begin
    if (power_rst_n !== 1'b1) begin
      run_cycle <= 0;
    end else begin
      run_cycle <= run_cycle + 1;
    end
  end

  // soft reset while the sources offer their first job and beat, so nothing has been taken
  // and the expected streams stay those of the model
  always @(posedge clk) begin
    if (power_rst_n !== 1'b1) begin
      start_soft_rst <= 1'b0;
    end else begin
      start_soft_rst <= (soft_rst_len > 0) && (run_cycle + 1 >= soft_rst_at) &&
          (run_cycle + 1 < soft_rst_at + soft_rst_len);
    end
  end

  // reset in mid-traffic, after a given beat at the input or the output
  always @(posedge clk) begin
    if (power_rst_n === 1'b1) begin
      if (s_cw_tvalid === 1'b1 && s_cw_tready === 1'b1 && !in_reset) begin
        input_beats = input_beats + 1;
        last_input_cycle = run_cycle;
      end
      if (m_dec_tvalid === 1'b1 && m_dec_tready === 1'b1 && !in_reset) begin
        output_beats = output_beats + 1;
      end
      if (mid_on && reset_start < 0 &&
          (mid_on_output ? output_beats : input_beats) >= mid_beat) begin
        reset_start     = run_cycle + 1 + mid_delay;
        reset_end       = reset_start + mid_len;
        hold_end        = reset_end + after_hold;
        input_at_reset  = input_beats;
        output_at_reset = output_beats;
      end
      mid_rst <= (reset_start >= 0) && (run_cycle + 1 >= reset_start) && (run_cycle + 1 < reset_end);
      if (mid_rst) reset_begun = 1'b1;
    end
  end

  // no ready while either reset is active, and no valid from its second cycle
  always @(posedge clk) begin
    if (in_reset === 1'b1 &&
        (s_cw_tready === 1'b1 || s_job_ready === 1'b1 ||
         (reset_last === 1'b1 && (m_dec_tvalid === 1'b1 || m_job_valid === 1'b1)))) begin
      reset_transfers = reset_transfers + 1;
    end
    reset_last <= in_reset;
  end

  // random backpressure on both outputs, each held low for a set time first
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      m_dec_tready <= 1'b0;
      m_job_ready  <= 1'b0;
    end else begin
      draw = $urandom % 100;
      m_dec_tready <= (draw < ready_pct) && (run_cycle + 1 >= dec_hold) &&
          !(hold_end > reset_end && run_cycle + 1 >= reset_end && run_cycle + 1 < hold_end);
      draw = $urandom % 100;
      m_job_ready <= (draw < ready_pct) && (run_cycle + 1 >= job_hold);
    end
  end

  // checks around the mid-traffic reset
  always @(negedge clk) begin
    if (reset_end >= 0 && run_cycle == reset_end) begin
      if (busy !== 1'b0) begin
        $display("ERROR reset: busy is %b in the first cycle after the reset", busy);
        busy_errors = busy_errors + 1;
      end
      if (s_cw_tvalid !== 1'b1 && cw_have) begin
        $display("ERROR reset: no codeword beat offered in the first cycle after the reset");
        busy_errors = busy_errors + 1;
      end
      if (s_job_valid !== 1'b1 && job_have) begin
        $display("ERROR reset: no job offered in the first cycle after the reset");
        busy_errors = busy_errors + 1;
      end
    end
    if (reset_end >= 0 && run_cycle >= reset_end) begin
      if (first_job_after < 0 && s_job_valid === 1'b1 && s_job_ready === 1'b1) begin
        first_job_after = run_cycle - reset_end;
      end
      if (first_beat_after < 0 && s_cw_tvalid === 1'b1 && s_cw_tready === 1'b1) begin
        first_beat_after = run_cycle - reset_end;
      end
    end

    // every slot must be free, so the whole input fits while the output is held
    if (hold_end > reset_end && run_cycle == hold_end && (cw_have || s_cw_tvalid !== 1'b0)) begin
      $display("ERROR reset: input beat %0d still waits after %0d cycles of held output",
               input_beats, after_hold);
      hold_errors = hold_errors + 1;
    end
  end

  // expected decoded stream, compared in order, half a cycle ahead of the edge
  always @(negedge clk) begin
    if (mid_rst === 1'b1 && !dec_dropped) begin
      // drop the bursts cut by the reset
      while (exp_have && exp_burst < mid_bursts) begin
        next_exp();
        dropped_beats = dropped_beats + 1;
      end
      frame_bad   = 1'b0;
      dec_dropped = 1'b1;
    end
    if (m_dec_tvalid === 1'b1 && m_dec_tready === 1'b1 && in_reset !== 1'b1) begin
      if (!exp_have || (!dec_dropped && mid_on && exp_burst >= mid_bursts)) begin
        if (!dec_reported) begin
          $display("ERROR dec: extra beat %0d at %0t, observed kind %0d data %h", dec_beats, $time,
                   m_dec_tkind, m_dec_tdata);
        end
        dec_reported = 1'b1;
        dec_errors   = dec_errors + 1;
      end else begin
        if (m_dec_tkind !== exp_kind || m_dec_tdata !== exp_data) begin
          if (!dec_reported) begin
            $display("ERROR dec: mismatch at beat %0d, %0t", dec_beats, $time);
            $display("  expected kind %0d data %h", exp_kind, exp_data);
            $display("  observed kind %0d data %h", m_dec_tkind, m_dec_tdata);
          end
          dec_reported = 1'b1;
          dec_errors   = dec_errors + 1;
        end
        if (exp_kind == KIND_DATA && m_dec_tkind == KIND_DATA) begin
          next_exp();
          if (info_word !== m_dec_tdata) frame_bad = 1'b1;
        end else begin
          if (m_dec_tkind == KIND_CWE) begin
            frames     = frames + 1;
            iterations = iterations + {26'd0, m_dec_tdata[5:0]};
            if (frame_bad) frame_errors = frame_errors + 1;
            if (!m_dec_tdata[CWE_PASS]) syndrome_fails = syndrome_fails + 1;
            if (frame_bad && m_dec_tdata[CWE_PASS]) undetected = undetected + 1;
            frame_bad = 1'b0;
          end
          next_exp();
        end
      end
      dec_beats = dec_beats + 1;
    end
  end

  // expected jobs
  always @(negedge clk) begin
    if (mid_rst === 1'b1 && !job_dropped) begin
      while (exp_job_have && exp_job_index < mid_bursts) begin
        next_exp_job();
        dropped_jobs = dropped_jobs + 1;
      end
      job_dropped = 1'b1;
    end
    if (m_job_valid === 1'b1 && m_job_ready === 1'b1 && in_reset !== 1'b1) begin
      if (!exp_job_have || (!job_dropped && mid_on && exp_job_index >= mid_bursts)) begin
        if (!job_reported) begin
          $display("ERROR dec_job: extra job %0d at %0t, observed %h", job_beats, $time,
                   m_job_data);
        end
        job_reported = 1'b1;
        job_errors   = job_errors + 1;
      end else begin
        if (m_job_data !== exp_job) begin
          if (!job_reported) begin
            $display("ERROR dec_job: mismatch at job %0d, %0t", job_beats, $time);
            $display("  expected %h", exp_job);
            $display("  observed %h", m_job_data);
          end
          job_reported = 1'b1;
          job_errors   = job_errors + 1;
        end
        next_exp_job();
      end
      job_beats = job_beats + 1;
    end
  end

  assign dec_done = !exp_have;
  assign job_done = !exp_job_have;

  initial begin
    frames          = 0;
    frame_errors    = 0;
    syndrome_fails  = 0;
    undetected      = 0;
    iterations      = 0;
    frame_bad       = 1'b0;
    reset_transfers = 0;
    dec_errors      = 0;
    dec_beats       = 0;
    job_errors      = 0;
    job_beats       = 0;
    dec_reported    = 1'b0;
    job_reported    = 1'b0;
  end

  // finish on completion or time-out
  initial begin
    cycle = 0;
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
    if (cw_fd == 0 || job_fd == 0 || info_fd == 0 || dec_fd == 0 || dec_job_fd == 0) begin
      $display("ERROR files: cannot open the vectors in %s", dir);
      total_errors = total_errors + 1;
    end
    if (mid_reset != "none" && !mid_on) begin
      $display("ERROR reset: mid_reset %s is neither soft nor rst_n", mid_reset);
      total_errors = total_errors + 1;
    end
    if (mid_on && !mid_on_output && mid_reset_on != "input") begin
      $display("ERROR reset: mid_reset_on %s is neither input nor output", mid_reset_on);
      total_errors = total_errors + 1;
    end
    if (mid_on && reset_end < 0) begin
      $display("ERROR reset: the mid-traffic reset never started");
      total_errors = total_errors + 1;
    end
    if (cycle >= timeout) begin
      $display("ERROR watchdog: no completion after %0d cycles", timeout);
      total_errors = total_errors + 1;
    end else begin
      repeat (drain) @(posedge clk);
    end
    @(posedge clk);
    if (exp_have) begin
      $display("ERROR dec: missing beats from beat %0d on", dec_beats);
      total_errors = total_errors + 1;
    end
    if (exp_job_have) begin
      $display("ERROR dec_job: missing jobs from job %0d on", job_beats);
      total_errors = total_errors + 1;
    end
    total_errors = total_errors + dec_errors + job_errors + busy_errors + hold_errors;
    if (reset_end >= 0) begin
      $display(
          "figure: %s in cycles %0d to %0d after %0d input and %0d output beats, %0d expected beats and %0d jobs dropped, first job and beat taken %0d and %0d cycles after it",
          mid_reset, reset_start, reset_end - 1, input_at_reset, output_at_reset, dropped_beats,
          dropped_jobs, first_job_after, first_beat_after);
      if (after_hold > 0) begin
        $display("figure: last input beat %0d cycles after the reset, output held for %0d",
                 last_input_cycle - reset_end, after_hold);
      end
    end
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
