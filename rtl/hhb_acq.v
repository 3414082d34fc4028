`include "hhb_defs.vh"

module hhb_acq (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      soft_rst,
    input  wire                      s_mf_tvalid,
    output wire                      s_mf_tready,
    input  wire [              31:0] s_mf_tdata,
    input  wire [   `HHB_KIND_W-1:0] s_mf_tkind,
    input  wire                      s_job_valid,
    output wire                      s_job_ready,
    input  wire [`HHB_TIM_JOB_W-1:0] s_job_data,
    output wire                      m_job_valid,
    input  wire                      m_job_ready,
    output wire [`HHB_ACQ_JOB_W-1:0] m_job_data,
    output wire                      m_uw_valid,
    input  wire                      m_uw_ready,
    output wire                      m_uw_found,
    output wire [              15:0] m_uw_pos,
    output wire [              15:0] m_uw_frac,
    output wire                      m_sym_tvalid,
    input  wire                      m_sym_tready,
    output wire [              31:0] m_sym_tdata,
    output wire [   `HHB_KIND_W-1:0] m_sym_tkind,
    output wire                      busy
);

  localparam integer JOB_W = `HHB_ACQ_JOB_W;
  localparam integer IQ_W = `HHB_IQ_W;
  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer UW_MAX = 128;
  localparam integer TAPS = UW_MAX - 1;
  localparam integer ENTRY_W = IQ_W + 1;
  localparam integer SYM_DEPTH = 512;
  localparam integer SYM_ADDR_W = 9;
  localparam integer JOB_QUEUE_DEPTH = 2;
  localparam integer JOB_QUEUE_LEVEL_W = 2;
  localparam [15:0] WINDOW_EXTRA = 16'd32;
  localparam [7:0] REPLAY_LEAD = `HHB_REPLAY_LEAD;
  localparam [7:0] COUNT_MAX = 8'hff;
  localparam [6:0] UW_LAST_MAX = 7'd127;

  localparam [2:0] IN_IDLE = 3'd0;
  localparam [2:0] IN_PASS1 = 3'd1;
  localparam [2:0] IN_DRAIN = 3'd2;
  localparam [2:0] IN_PASS2 = 3'd3;
  localparam [2:0] IN_FINISH = 3'd4;
  localparam [2:0] IN_CLOSE = 3'd5;
  localparam [2:0] IN_EOP = 3'd6;

  localparam [1:0] OUT_JOB = 2'd0;
  localparam [1:0] OUT_SOB = 2'd1;
  localparam [1:0] OUT_BODY = 2'd2;

  // The valid outputs come straight from flops that clear at the end of the
  // first reset cycle, because a reset input arrives too late for a gate ahead
  // of an output. hhb_tim and hhb_trk hold their readies low in that cycle.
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

  // job taken from hhb_tim, with the correlator taps derived on load
  reg job_valid_reg;
  reg [JOB_W-1:0] job_reg;
  reg [UW_MAX-1:0] uw_reg;
  reg [6:0] uw_last_reg;
  reg [15:0] uw_threshold_reg;
  reg [TAPS-1:0] tap_sign_reg;
  reg [TAPS-1:0] tap_first_reg;
  reg [7:0] pair_delay_reg;
  reg [15:0] window_last_reg;

  wire [UW_MAX-1:0] load_uw = s_job_data[`HHB_TIM_JOB_UW];
  wire [6:0] load_last = s_job_data[`HHB_TIM_JOB_UW_LEN];
  wire [5:0] load_search = s_job_data[`HHB_TIM_JOB_SEARCH];
  wire [UW_MAX-1:0] load_change = (load_uw ^ {load_uw[UW_MAX-2:0], 1'b0}) &
      {{(UW_MAX - 1) {1'b1}}, 1'b0};
  wire [UW_MAX-1:0] change_reversed;
  wire [6:0] tap_shift = UW_LAST_MAX - load_last;
  // bit 127 would hold the change into bit 0, which is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [UW_MAX-1:0] tap_sign_next = change_reversed >> tap_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  // bit 0 would stand for L = 1, which has no tap
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAPS:0] tap_first_next = {{TAPS{1'b0}}, 1'b1} << load_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      15:0] window_next = {9'd0, load_search, 1'b0} + 16'd2 + WINDOW_EXTRA +
      {8'd0, load_last, 1'b0};

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < UW_MAX; bit_index = bit_index + 1) begin : g_reverse
      assign change_reversed[bit_index] = load_change[UW_MAX-1-bit_index];
    end
  endgenerate

  wire        job_take = s_job_valid && s_job_ready;

  // input side
  reg  [ 2:0] in_state_reg;
  reg         answer_due_reg;
  reg         eob_pending_reg;
  reg         fields_written_reg;
  reg         job_pushed_reg;
  reg  [ 7:0] beat_count_reg;

  wire [ 6:0] uw_last = uw_last_reg;
  wire [ 7:0] uw_end = REPLAY_LEAD + {1'b0, uw_last};
  wire        is_data = (s_mf_tkind == `HHB_KIND_DATA);
  wire        is_sob = (s_mf_tkind == `HHB_KIND_SOB);
  wire        is_eob = (s_mf_tkind == `HHB_KIND_EOB);
  wire        is_sor = (s_mf_tkind == `HHB_KIND_SOR);
  wire        is_eop = (s_mf_tkind == `HHB_KIND_EOP);
  wire        in_lead = (beat_count_reg < REPLAY_LEAD);
  wire        in_word = !in_lead && (beat_count_reg <= uw_end);
  wire        word_last = (beat_count_reg == uw_end);
  wire        to_fifo = is_eob || (is_data && !in_lead && !in_word);

  wire        fifo_s_ready;
  wire        jobq_s_ready;
  wire        corr_busy;
  wire        peak_busy;
  wire        peak_open;
  wire        peak_answered;
  wire        peak_found;
  wire [15:0] peak_position;
  wire [15:0] peak_fraction;
  wire [15:0] peak_metric;
  wire        peak_uw_valid;
  wire        est_done;
  wire        est_busy;
  wire [15:0] est_freq;
  wire [15:0] est_phase;
  wire [15:0] est_amp;
  wire [15:0] est_inv_amp;
  wire [15:0] est_snr;

  // unique-word symbols are taken every other clock at most, for the estimator's shared multipliers
  reg         word_gap_reg;
  wire        word_wait = word_gap_reg && is_data && in_word;

  reg         mf_ready;
  always @(*) begin
    case (in_state_reg)
      IN_IDLE:  mf_ready = job_valid_reg;
      IN_PASS1: mf_ready = 1'b1;
      IN_PASS2: mf_ready = to_fifo ? fifo_s_ready : !word_wait;
      default:  mf_ready = 1'b0;
    endcase
  end

  assign s_mf_tready = mf_ready && port_open;
  assign s_job_ready = !job_valid_reg && port_open;

  wire mf_take = s_mf_tvalid && s_mf_tready;
  wire burst_start = (in_state_reg == IN_IDLE) && mf_take && is_sob;
  wire pass1_sample = (in_state_reg == IN_PASS1) && mf_take && is_data;
  wire word_sample = (in_state_reg == IN_PASS2) && mf_take && is_data && in_word;
  wire pass2_eob = (in_state_reg == IN_PASS2) && mf_take && is_eob;
  wire estimate_start = (word_sample && word_last) || (pass2_eob && (in_lead || in_word));

  always @(posedge clk) begin
    if (rst) begin
      word_gap_reg <= 1'b0;
    end else begin
      word_gap_reg <= word_sample;
    end
  end
  wire pipes_empty = !corr_busy && !peak_busy;
  wire drained = pipes_empty && (peak_answered || (peak_open && !answer_due_reg));

  // an early end still lets the samples already taken decide, to keep timing out of the outcome
  wire pass1_ended = (in_state_reg == IN_DRAIN) || (in_state_reg == IN_EOP);
  wire search_finish = pass1_ended && pipes_empty && peak_open && answer_due_reg;
  wire close_eob = (in_state_reg == IN_CLOSE) && eob_pending_reg;
  wire close_job = (in_state_reg == IN_CLOSE) && !eob_pending_reg;
  wire in_replay = (in_state_reg == IN_PASS2) || (in_state_reg == IN_FINISH);
  wire write_fields = in_replay && est_done && !fields_written_reg;
  wire replay_job = in_replay && fields_written_reg && !job_pushed_reg;
  wire job_push = close_job || replay_job;

  always @(posedge clk) begin
    if (rst) begin
      in_state_reg       <= IN_IDLE;
      answer_due_reg     <= 1'b0;
      eob_pending_reg    <= 1'b0;
      beat_count_reg     <= 8'd0;
      fields_written_reg <= 1'b0;
      job_pushed_reg     <= 1'b0;
    end else begin
      if (write_fields) begin
        fields_written_reg <= 1'b1;
      end
      if (replay_job && jobq_s_ready) begin
        job_pushed_reg <= 1'b1;
      end
      case (in_state_reg)
        IN_IDLE: begin
          if (burst_start) begin
            in_state_reg       <= IN_PASS1;
            answer_due_reg     <= 1'b0;
            fields_written_reg <= 1'b0;
            job_pushed_reg     <= 1'b0;
          end
        end
        IN_PASS1: begin
          if (pass1_sample) begin
            answer_due_reg <= 1'b1;
          end
          if (mf_take && is_eob) begin
            in_state_reg <= IN_DRAIN;
          end else if (mf_take && is_sor) begin
            in_state_reg   <= IN_PASS2;
            beat_count_reg <= 8'd0;
          end else if (mf_take && is_eop) begin
            in_state_reg   <= IN_EOP;
            answer_due_reg <= 1'b1;
          end
        end
        IN_EOP: begin
          if (peak_answered) begin
            in_state_reg <= IN_PASS1;
          end
        end
        IN_DRAIN: begin
          if (drained) begin
            in_state_reg    <= IN_CLOSE;
            eob_pending_reg <= 1'b1;
          end
        end
        IN_PASS2: begin
          if (mf_take && is_data && beat_count_reg != COUNT_MAX) begin
            beat_count_reg <= beat_count_reg + 8'd1;
          end
          if (pass2_eob) begin
            in_state_reg <= IN_FINISH;
          end
        end
        IN_FINISH: begin
          if (job_pushed_reg) begin
            in_state_reg <= IN_IDLE;
          end
        end
        default: begin
          if (close_eob && fifo_s_ready) begin
            eob_pending_reg <= 1'b0;
          end
          if (close_job && jobq_s_ready) begin
            in_state_reg <= IN_IDLE;
          end
        end
      endcase
    end
  end

  // job register and the fields this unit writes
  always @(posedge clk) begin
    if (rst) begin
      job_valid_reg <= 1'b0;
    end else if (job_take) begin
      job_valid_reg <= 1'b1;
    end else if ((close_job && jobq_s_ready) || (in_state_reg == IN_FINISH && job_pushed_reg)) begin
      job_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      job_reg                        <= {JOB_W{1'b0}};
      job_reg[`HHB_ACQ_JOB_FROM_TIM] <= s_job_data[`HHB_TIM_JOB_ONWARD];
      uw_reg                         <= load_uw;
      uw_last_reg                    <= load_last;
      uw_threshold_reg               <= s_job_data[`HHB_TIM_JOB_UW_THR];
      tap_sign_reg                   <= tap_sign_next[TAPS-1:0];
      tap_first_reg                  <= tap_first_next[TAPS:1];
      pair_delay_reg                 <= {load_last, 1'b0};
      window_last_reg                <= window_next;
    end else begin
      if (in_state_reg == IN_DRAIN && drained && answer_due_reg) begin
        job_reg[`HHB_ACQ_JOB_NO_UW]     <= 1'b1;
        job_reg[`HHB_ACQ_JOB_UW_METRIC] <= peak_metric;
        job_reg[`HHB_ACQ_JOB_UW_POS]    <= peak_position;
        job_reg[`HHB_ACQ_JOB_UW_FRAC]   <= peak_fraction;
      end
      if (write_fields) begin
        job_reg[`HHB_ACQ_JOB_NO_UW]       <= 1'b0;
        job_reg[`HHB_ACQ_JOB_UW_METRIC]   <= peak_metric;
        job_reg[`HHB_ACQ_JOB_UW_POS]      <= peak_position;
        job_reg[`HHB_ACQ_JOB_UW_FRAC]     <= peak_fraction;
        job_reg[`HHB_ACQ_JOB_FREQ_COARSE] <= est_freq;
        job_reg[`HHB_ACQ_JOB_PHASE]       <= est_phase;
        job_reg[`HHB_ACQ_JOB_AMP]         <= est_amp;
        job_reg[`HHB_ACQ_JOB_INV_AMP]     <= est_inv_amp;
        job_reg[`HHB_ACQ_JOB_SNR]         <= est_snr;
      end
    end
  end

  // pass 1
  wire        corr_valid;
  wire [30:0] corr_re;
  wire [30:0] corr_im;
  wire [31:0] corr_energy;

  hhb_acq_corr #(
      .TAPS(TAPS)
  ) u_corr (
      .clk        (clk),
      .rst        (rst),
      .clear      (burst_start),
      .tap_sign   (tap_sign_reg),
      .tap_first  (tap_first_reg),
      .pair_delay (pair_delay_reg),
      .short_word (uw_last == 7'd0),
      .in_valid   (pass1_sample),
      .in_data    (s_mf_tdata),
      .out_valid  (corr_valid),
      .out_corr_re(corr_re),
      .out_corr_im(corr_im),
      .out_energy (corr_energy),
      .busy       (corr_busy)
  );

  hhb_acq_peak u_peak (
      .clk        (clk),
      .rst        (valid_rst),
      .clear      (burst_start),
      .threshold  (uw_threshold_reg),
      .first_index({8'd0, pair_delay_reg}),
      .window_last(window_last_reg),
      .in_valid   (corr_valid),
      .in_corr_re (corr_re),
      .in_corr_im (corr_im),
      .in_energy  (corr_energy),
      .finish     (search_finish),
      .m_uw_valid (peak_uw_valid),
      .m_uw_ready (m_uw_ready),
      .found      (peak_found),
      .position   (peak_position),
      .fraction   (peak_fraction),
      .metric     (peak_metric),
      .search_open(peak_open),
      .answered   (peak_answered),
      .busy       (peak_busy)
  );

  assign m_uw_valid = peak_uw_valid;
  assign m_uw_found = peak_found;
  assign m_uw_pos   = peak_position;
  assign m_uw_frac  = peak_fraction;

  // pass 2
  hhb_acq_est u_est (
      .clk     (clk),
      .rst     (rst),
      .clear   (burst_start),
      .uw_bits (uw_reg),
      .uw_last (uw_last),
      .in_valid(word_sample),
      .in_data (s_mf_tdata),
      .start   (estimate_start),
      .done    (est_done),
      .freq    (est_freq),
      .phase   (est_phase),
      .amp     (est_amp),
      .inv_amp (est_inv_amp),
      .snr     (est_snr),
      .busy    (est_busy)
  );

  // symbols after the unique word, and one end entry per burst
  wire fifo_s_valid = close_eob ||
      ((in_state_reg == IN_PASS2) && s_mf_tvalid && to_fifo && port_open);
  wire [ENTRY_W-1:0] fifo_s_data = (close_eob || is_eob) ? {1'b1, {IQ_W{1'b0}}} :
      {1'b0, s_mf_tdata};
  wire fifo_m_valid;
  wire fifo_m_ready;
  wire [ENTRY_W-1:0] fifo_m_data;
  wire fifo_empty;

  hhb_acq_sym_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (SYM_DEPTH),
      .ADDR_W(SYM_ADDR_W)
  ) u_sym_fifo (
      .clk    (clk),
      .rst    (valid_rst),
      .s_valid(fifo_s_valid),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .empty  (fifo_empty)
  );

  // finished jobs
  wire                         jobq_m_valid;
  wire                         jobq_m_ready;
  wire [            JOB_W-1:0] jobq_m_data;
  wire [JOB_QUEUE_LEVEL_W-1:0] jobq_level;

  hhb_fifo #(
      .WIDTH  (JOB_W),
      .DEPTH  (JOB_QUEUE_DEPTH),
      .LEVEL_W(JOB_QUEUE_LEVEL_W)
  ) u_job_queue (
      .clk    (clk),
      .rst    (valid_rst),
      .s_valid(job_push),
      .s_ready(jobq_s_ready),
      .s_data (job_reg),
      .m_valid(jobq_m_valid),
      .m_ready(jobq_m_ready),
      .m_data (jobq_m_data),
      .level  (jobq_level)
  );

  // output side
  reg  [      1:0] out_state_reg;
  reg  [TAG_W-1:0] out_tag_reg;

  wire             out_body = (out_state_reg == OUT_BODY);
  wire             head_is_eob = fifo_m_data[IQ_W];
  wire [ IQ_W-1:0] marker_data = {{(IQ_W - TAG_W) {1'b0}}, out_tag_reg};

  wire             job_offer = (out_state_reg == OUT_JOB) && jobq_m_valid;

  assign m_job_valid = job_offer;
  assign m_job_data = jobq_m_data;
  assign jobq_m_ready = (out_state_reg == OUT_JOB) && m_job_ready && port_open;

  assign m_sym_tvalid = (out_state_reg == OUT_SOB) || (out_body && fifo_m_valid);
  assign m_sym_tkind = (out_state_reg == OUT_SOB) ? `HHB_KIND_SOB :
      (head_is_eob ? `HHB_KIND_EOB : `HHB_KIND_DATA);
  assign m_sym_tdata = (out_state_reg == OUT_SOB || head_is_eob) ? marker_data :
      fifo_m_data[IQ_W-1:0];
  assign fifo_m_ready = out_body && m_sym_tready && port_open;

  always @(posedge clk) begin
    if (valid_rst) begin
      out_state_reg <= OUT_JOB;
      out_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      case (out_state_reg)
        OUT_JOB: begin
          if (job_offer && m_job_ready) begin
            out_state_reg <= OUT_SOB;
            out_tag_reg   <= jobq_m_data[`HHB_ACQ_JOB_TAG];
          end
        end
        OUT_SOB: begin
          if (m_sym_tready) begin
            out_state_reg <= OUT_BODY;
          end
        end
        default: begin
          if (fifo_m_valid && m_sym_tready && head_is_eob) begin
            out_state_reg <= OUT_JOB;
          end
        end
      endcase
    end
  end

  // the state is stale until the registered reset has cleared it
  assign busy = !rst && (job_valid_reg || (in_state_reg != IN_IDLE) || est_busy || corr_busy ||
      peak_busy || peak_uw_valid || (jobq_level != {JOB_QUEUE_LEVEL_W{1'b0}}) || !fifo_empty ||
      (out_state_reg != OUT_JOB));

endmodule
