`timescale 1ns / 1ps

`include "hhb_defs.vh"

module hhb_tim_tb;

  localparam real CLK_HALF = 6.25;
  localparam integer RESET_CYCLES = 8;
  localparam integer JOB_IN_W = `HHB_RSMP_JOB_W;
  localparam integer JOB_W = `HHB_TIM_JOB_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer IQ_W = `HHB_IQ_W;

  reg                    clk;
  reg                    rst_n;
  reg                    soft_rst;
  integer                cycle;
  integer                timeout;
  integer                drain;
  integer                ready_pct;
  integer                seed;
  integer                total_errors;
  string                 dir;
  string                 test_name;

  // dut ports
  reg                    s_smp_tvalid;
  reg     [    IQ_W-1:0] s_smp_tdata;
  reg     [  KIND_W-1:0] s_smp_tkind;
  reg                    s_job_valid;
  wire                   s_job_ready;
  reg     [JOB_IN_W-1:0] s_job_data;
  wire                   m_job_valid;
  reg                    m_job_ready;
  wire    [   JOB_W-1:0] m_job_data;
  wire                   m_mf_tvalid;
  reg                    m_mf_tready;
  wire    [    IQ_W-1:0] m_mf_tdata;
  wire    [  KIND_W-1:0] m_mf_tkind;
  reg                    s_uw_valid;
  wire                   s_uw_ready;
  reg                    s_uw_found;
  reg     [        15:0] s_uw_pos;
  reg     [        15:0] s_uw_frac;
  wire                   m_res_valid;
  reg                    m_res_ready;
  wire    [        16:0] m_res_data;
  wire                   ovf_sample;
  wire                   busy;

  // completion flags
  reg                    smp_done;
  reg                    job_done;
  reg                    uw_done;
  reg                    mf_done;
  wire                   job_mon_done;
  wire    [        31:0] job_mon_errors;
  wire    [        31:0] job_mon_beats;
  wire                   res_mon_done;
  wire    [        31:0] res_mon_errors;
  wire    [        31:0] res_mon_beats;
  reg                    check_end;
  integer                mf_errors;
  integer                ovf_count;
  integer                ovf_expected;

  // burst progress seen on m_mf
  integer                mf_bursts;
  integer                pass1_beats;
  reg                    in_pass1;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  hhb_tim u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_smp_tvalid(s_smp_tvalid),
      .s_smp_tdata (s_smp_tdata),
      .s_smp_tkind (s_smp_tkind),
      .s_job_valid (s_job_valid),
      .s_job_ready (s_job_ready),
      .s_job_data  (s_job_data),
      .m_job_valid (m_job_valid),
      .m_job_ready (m_job_ready),
      .m_job_data  (m_job_data),
      .m_mf_tvalid (m_mf_tvalid),
      .m_mf_tready (m_mf_tready),
      .m_mf_tdata  (m_mf_tdata),
      .m_mf_tkind  (m_mf_tkind),
      .m_res_valid (m_res_valid),
      .m_res_ready (m_res_ready),
      .m_res_data  (m_res_data),
      .s_uw_valid  (s_uw_valid),
      .s_uw_ready  (s_uw_ready),
      .s_uw_found  (s_uw_found),
      .s_uw_pos    (s_uw_pos),
      .s_uw_frac   (s_uw_frac),
      .ovf_sample  (ovf_sample),
      .busy        (busy)
  );

  hhb_tb_mon #(
      .W   (JOB_W),
      .NAME("tim_job")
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

  hhb_tb_mon #(
      .W   (17),
      .NAME("tim_res")
  ) u_mon_res (
      .clk      (clk),
      .valid    (m_res_valid),
      .ready    (m_res_ready),
      .kind     (3'd0),
      .data     (m_res_data),
      .check_end(check_end),
      .done     (res_mon_done),
      .errors   (res_mon_errors),
      .beats    (res_mon_beats)
  );

  // settings and reset
  initial begin
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("test=%s", test_name)) test_name = "hhb_tim_tb";
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 2000000;
    if (!$value$plusargs("drain=%d", drain)) drain = 200;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = $urandom(seed);
    if (!$value$plusargs("ovf=%d", ovf_expected)) ovf_expected = 0;
    rst_n    = 1'b0;
    soft_rst = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // random ready on every output
  // with job_hold_at set, m_job_ready stays low from the transfer before that job until it
  // has been offered for job_hold cycles, so the buffer and the marker FIFO move on under it
  integer job_hold;
  integer job_hold_at;
  integer job_held;
  reg job_pick;

  initial begin
    if (!$value$plusargs("job_hold=%d", job_hold)) job_hold = 0;
    if (!$value$plusargs("job_hold_at=%d", job_hold_at)) job_hold_at = -1;
    job_held = 0;
  end

  always @(negedge clk) begin
    if (m_job_valid === 1'b1 && job_mon_beats == job_hold_at) job_held <= job_held + 1;
  end

  initial begin
    m_mf_tready = 1'b0;
    m_job_ready = 1'b0;
    m_res_ready = 1'b0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      m_mf_tready <= ($urandom % 100) < ready_pct;
      job_pick = ($urandom % 100) < ready_pct;
      m_job_ready <= job_pick && !(job_mon_beats == job_hold_at && job_held < job_hold);
      m_res_ready <= ($urandom % 100) < ready_pct;
    end
  end

  // resampled stream, no backpressure: each line is idle cycles, kind, data
  integer smp_fd;
  integer smp_count;
  integer in_sob_count;
  integer in_eob_count;
  integer smp_gap;
  reg [KIND_W-1:0] smp_kind;
  reg [IQ_W-1:0] smp_data;

  initial begin
    s_smp_tvalid = 1'b0;
    s_smp_tdata  = {IQ_W{1'b0}};
    s_smp_tkind  = `HHB_KIND_DATA;
    smp_done     = 1'b0;
    in_sob_count = 0;
    in_eob_count = 0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    smp_fd = $fopen({dir, "/tim_in.txt"}, "r");
    if (smp_fd == 0) begin
      $display("ERROR tim_in: cannot open %s/tim_in.txt", dir);
      smp_done = 1'b1;
    end else begin
      while (rst_n !== 1'b1) @(posedge clk);
      repeat (4) @(posedge clk);
      smp_count = $fscanf(smp_fd, "%h %h %h\n", smp_gap, smp_kind, smp_data);
      while (smp_count == 3) begin
        repeat (smp_gap) @(posedge clk);
        s_smp_tvalid <= 1'b1;
        s_smp_tkind  <= smp_kind;
        s_smp_tdata  <= smp_data;
        @(posedge clk);
        if (smp_kind == `HHB_KIND_SOB) in_sob_count = in_sob_count + 1;
        if (smp_kind == `HHB_KIND_EOB) in_eob_count = in_eob_count + 1;
        smp_count = $fscanf(smp_fd, "%h %h %h\n", smp_gap, smp_kind, smp_data);
        // valid drops only before a gap, because Verilator keeps the first of two writes to
        // one signal in a time step when the process waits on the clock
        if (smp_count != 3 || smp_gap != 0) s_smp_tvalid <= 1'b0;
      end
      smp_done = 1'b1;
    end
  end

  // handshake drivers change their outputs on the falling edge and see a
  // transfer from the ready level there, which is free of scheduling races
  // between simulators

  // jobs: job_order 0 offers each job as early as the unit takes it, 1 after
  // its burst's SOB has entered and 2 after its EOB has entered, as hhb_rsmp does
  integer job_fd;
  integer job_count;
  integer job_index;
  // verilator lint_off UNDRIVEN
  // set by a plusarg, which lint does not see
  integer job_order;
  // verilator lint_on UNDRIVEN
  reg [JOB_IN_W-1:0] job_word;
  // verilator lint_off UNUSEDSIGNAL
  // the kind column of the job file is always DATA
  reg [KIND_W-1:0] job_kind_in;
  // verilator lint_on UNUSEDSIGNAL

  initial begin
    s_job_valid = 1'b0;
    s_job_data  = {JOB_IN_W{1'b0}};
    job_done    = 1'b0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    job_fd = $fopen({dir, "/tim_job_in.txt"}, "r");
    if (job_fd == 0) begin
      $display("ERROR tim_job_in: cannot open %s/tim_job_in.txt", dir);
      job_done = 1'b1;
    end else begin
      while (rst_n !== 1'b1) @(posedge clk);
      job_count = $fscanf(job_fd, "%h %h\n", job_kind_in, job_word);
      while (job_count == 2) begin
        while ((job_order == 1 && in_sob_count <= job_index)
               || (job_order == 2 && in_eob_count <= job_index))
        @(posedge clk);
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

  // unique-word answers: burst index, pass-1 beats to wait for, found, pos, frac
  integer uw_fd;
  integer uw_count;
  integer uw_burst;
  integer uw_after;
  reg uw_found_in;
  reg [15:0] uw_pos_in;
  reg [15:0] uw_frac_in;

  initial begin
    s_uw_valid = 1'b0;
    s_uw_found = 1'b0;
    s_uw_pos   = 16'd0;
    s_uw_frac  = 16'd0;
    uw_done    = 1'b0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    uw_fd = $fopen({dir, "/tim_uw_in.txt"}, "r");
    if (uw_fd == 0) begin
      $display("ERROR tim_uw_in: cannot open %s/tim_uw_in.txt", dir);
      uw_done = 1'b1;
    end else begin
      while (rst_n !== 1'b1) @(posedge clk);
      uw_count = $fscanf(uw_fd, "%d %d %h %h %h\n", uw_burst, uw_after, uw_found_in, uw_pos_in,
                         uw_frac_in);
      while (uw_count == 5) begin
        while (!(mf_bursts == uw_burst + 1 && pass1_beats >= uw_after)) @(posedge clk);
        @(negedge clk);
        s_uw_valid = 1'b1;
        s_uw_found = uw_found_in;
        s_uw_pos   = uw_pos_in;
        s_uw_frac  = uw_frac_in;
        #1;
        while (s_uw_ready !== 1'b1) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        s_uw_valid = 1'b0;
        uw_count = $fscanf(uw_fd, "%d %d %h %h %h\n", uw_burst, uw_after, uw_found_in, uw_pos_in,
                           uw_frac_in);
      end
      uw_done = 1'b1;
    end
  end

  // matched stream: pass 1 may stop at any point after the answer, so the
  // expected pass-1 beats that were not sent are skipped at the next marker
  integer mf_fd;
  integer mf_count;
  integer mf_beat;
  reg [KIND_W-1:0] exp_kind;
  reg [IQ_W-1:0] exp_data;
  reg have_exp;
  reg exp_pass1;
  reg mf_reported;
  integer mf_report_limit;
  integer mf_dump;
  integer mf_dump_fd;

  task automatic mf_fetch;
    begin
      mf_count = $fscanf(mf_fd, "%h %h\n", exp_kind, exp_data);
      have_exp = (mf_count == 2);
      mf_done  = !have_exp;
    end
  endtask

  initial begin
    mf_errors   = 0;
    mf_beat     = 0;
    mf_bursts   = 0;
    pass1_beats = 0;
    in_pass1    = 1'b0;
    exp_pass1   = 1'b0;
    have_exp    = 1'b0;
    mf_done     = 1'b0;
    mf_reported = 1'b0;
    if (!$value$plusargs("report=%d", mf_report_limit)) mf_report_limit = 1;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    if (!$value$plusargs("dump=%d", mf_dump)) mf_dump = 0;
    mf_dump_fd = (mf_dump != 0) ? $fopen({dir, "/mf.observed.txt"}, "w") : 0;
    mf_fd = $fopen({dir, "/mf.txt"}, "r");
    if (mf_fd == 0) begin
      $display("ERROR mf: cannot open %s/mf.txt", dir);
      mf_errors = 1;
      mf_done   = 1'b1;
    end else begin
      mf_fetch();
    end
  end

  // verilator lint_off BLKSEQ
  // the checker walks the vector file within one clock, so it updates in place
  always @(posedge clk) begin
    if (m_mf_tvalid === 1'b1 && m_mf_tready === 1'b1 && mf_dump_fd != 0) begin
      $fdisplay(mf_dump_fd, "%h %h", m_mf_tkind, m_mf_tdata);
    end
    if (m_mf_tvalid === 1'b1 && m_mf_tready === 1'b1 && mf_fd != 0) begin
      if (m_mf_tkind != `HHB_KIND_DATA && have_exp && exp_pass1 && exp_kind == `HHB_KIND_DATA) begin
        while (have_exp && exp_kind == `HHB_KIND_DATA) mf_fetch();
      end
      // an EOP may end a pass 1 whose answer came late, so the model lists
      // only the EOPs that every timing requires
      if (m_mf_tkind == `HHB_KIND_EOP && (!have_exp || exp_kind != `HHB_KIND_EOP)) begin
        in_pass1 = 1'b0;
      end else if (!have_exp) begin
        if (!mf_reported)
          $display(
              "ERROR mf: extra beat %0d, observed kind %0d data %h", mf_beat, m_mf_tkind, m_mf_tdata
          );
        mf_reported = 1'b1;
        mf_errors   = mf_errors + 1;
      end else begin
        if (m_mf_tkind !== exp_kind || m_mf_tdata !== exp_data) begin
          if (mf_errors < mf_report_limit) begin
            $display("ERROR mf: mismatch at beat %0d (burst %0d, pass-1 beat %0d)", mf_beat,
                     mf_bursts, pass1_beats);
            $display("  expected kind %0d data %h", exp_kind, exp_data);
            $display("  observed kind %0d data %h", m_mf_tkind, m_mf_tdata);
          end
          mf_reported = 1'b1;
          mf_errors   = mf_errors + 1;
        end
        if (exp_kind == `HHB_KIND_SOB) exp_pass1 = 1'b1;
        else if (exp_kind != `HHB_KIND_DATA) exp_pass1 = 1'b0;
        mf_fetch();
      end
      case (m_mf_tkind)
        `HHB_KIND_SOB: begin
          mf_bursts   = mf_bursts + 1;
          pass1_beats = 0;
          in_pass1    = 1'b1;
        end
        `HHB_KIND_DATA: if (in_pass1) pass1_beats = pass1_beats + 1;
        default: in_pass1 = 1'b0;
      endcase
      mf_beat = mf_beat + 1;
    end
  end

  // verilator lint_on BLKSEQ

  always @(posedge clk) begin
    if (rst_n === 1'b1 && ovf_sample === 1'b1) ovf_count <= ovf_count + 1;
  end

  // finish on completion or time-out
  initial begin
    ovf_count = 0;
    check_end = 1'b0;
    cycle     = 0;
    while (rst_n !== 1'b1) @(posedge clk);
    while (!(smp_done && job_done && uw_done && mf_done && job_mon_done && res_mon_done) && cycle < timeout) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    total_errors = 0;
    if (cycle >= timeout) begin
      $display("ERROR watchdog: no completion after %0d cycles (mf beat %0d, burst %0d)", timeout,
               mf_beat, mf_bursts);
      $display("  input %0d SOB %0d EOB, %0d jobs offered, job valid %b ready %b, answer valid %b",
               in_sob_count, in_eob_count, job_index, s_job_valid, s_job_ready, s_uw_valid);
      $display("  m_job_valid %b m_mf_tvalid %b busy %b", m_job_valid, m_mf_tvalid, busy);
      total_errors = total_errors + 1;
    end else begin
      repeat (drain) @(posedge clk);
    end
    if (have_exp) begin
      $display("ERROR mf: missing beats from beat %0d on", mf_beat);
      total_errors = total_errors + 1;
    end
    if (ovf_count != ovf_expected) begin
      $display("ERROR ovf_sample: %0d pulses, expected %0d", ovf_count, ovf_expected);
      total_errors = total_errors + 1;
    end
    check_end = 1'b1;
    if (mf_dump_fd != 0) $fclose(mf_dump_fd);
    @(posedge clk);
    total_errors = total_errors + mf_errors + job_mon_errors + res_mon_errors;
    if (total_errors == 0) begin
      $display("PASS %s: %0d matched beats, %0d jobs, %0d results, %0d cycles", test_name, mf_beat,
               job_mon_beats, res_mon_beats, cycle);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule
