`include "hhb_defs.vh"

module hhb_ctl_issue #(
    parameter integer LEVEL_W  = 5,
    parameter integer RECORD_W = 320
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire [              31:0] s_axis_tdata,
    input  wire                      s_axis_tvalid,
    input  wire                      sync,
    input  wire [              47:0] sync_value,
    output wire [              47:0] counter,
    input  wire [       LEVEL_W-1:0] queue_level,
    input  wire                      head_ready,
    input  wire                      next_ready,
    input  wire [      RECORD_W-1:0] head_words,
    input  wire [              47:0] next_start,
    output wire                      pop,
    input  wire [              15:0] tim_k1,
    input  wire [              15:0] tim_k2,
    input  wire [              15:0] agc_k,
    input  wire [              31:0] agc_level,
    input  wire [              15:0] pll_k1,
    input  wire [              15:0] pll_k2,
    input  wire [              15:0] uw_threshold,
    input  wire [              15:0] apsk_ring,
    // DECODER [7:6] reads as zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              11:0] decoder,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      m_smp_tvalid,
    output wire [              31:0] m_smp_tdata,
    output wire                      m_smp_sob,
    output wire                      m_smp_eob,
    output wire                      m_job_valid,
    input  wire                      m_job_ready,
    output wire [`HHB_CTL_JOB_W-1:0] m_job_data,
    input  wire                      tim_job_ready,
    output wire                      burst_active
);

  localparam integer JOB_W = `HHB_CTL_JOB_W;
  localparam integer COUNT_W = 48;
  localparam integer LEN_W = 32;
  localparam integer IQ_W = `HHB_IQ_W;
  localparam [LEVEL_W-1:0] LEVEL_TWO = 2;
  localparam [LEN_W-1:0] LEN_ONE = 1;

  // stage A: input register and sample count
  reg a_valid_reg;
  reg [IQ_W-1:0] a_data_reg;
  reg [COUNT_W-1:0] counter_reg;
  reg sync_pending_reg;

  // stage B: start compare against the head and the entry behind it
  reg b_valid_reg;
  reg [IQ_W-1:0] b_data_reg;
  reg b_head_valid_reg;
  reg b_head_zero_reg;
  reg b_head_late_reg;
  reg b_next_valid_reg;
  reg b_next_zero_reg;
  reg b_next_late_reg;
  reg b_shifted_reg;

  // stage C: output register and job offer
  reg c_valid_reg;
  reg [IQ_W-1:0] c_data_reg;
  reg c_start_reg;
  reg c_late_reg;
  reg c_ready_reg;
  reg [LEN_W-1:0] c_len_reg;
  reg [JOB_W-1:0] job_reg;

  // burst state after the last sample that left stage C
  reg active_reg;
  reg [LEN_W-1:0] remain_reg;
  reg end_len_reg;
  reg prev_offer_reg;
  reg older_offer_reg;
  reg prev_in_burst_reg;

  // descriptor words of the head
  // DESC1 [31:16] is the tag, DESC2 [7] and [31:30] are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] desc1 = head_words[63:32];
  wire [31:0] desc2 = head_words[95:64];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] desc4 = head_words[159:128];
  wire [31:0] desc3 = head_words[127:96];
  wire [LEN_W-1:0] burst_len = head_words[191:160];
  wire [127:0] head_uw = head_words[319:192];
  wire [47:0] head_start = {desc1[15:0], head_words[31:0]};

  wire [COUNT_W-1:0] head_diff = counter_reg - head_start;
  wire [COUNT_W-1:0] next_diff = counter_reg - next_start;
  wire head_zero = (counter_reg == head_start);
  wire next_zero = (counter_reg == next_start);

  // offer and handshake
  // the readies come a cycle ahead and are registered, so no output depends on them
  wire c_offer = c_start_reg || c_late_reg;
  wire job_valid = c_offer && !flush;
  wire taken = job_valid && c_ready_reg;
  wire sob = c_start_reg && taken;
  wire c_take = c_valid_reg && !flush;

  // head seen by the sample in stage B, after a pop in the cycle before
  wire head_valid = b_shifted_reg ? b_next_valid_reg : b_head_valid_reg;
  wire head_is_zero = b_shifted_reg ? b_next_zero_reg : b_head_zero_reg;
  wire head_is_late = b_shifted_reg ? b_next_late_reg : b_head_late_reg;

  // state after the sample in stage C, used only when that sample offers nothing
  // an offer in either of the two samples before holds off the next offer,
  // because hhb_rsmp takes no job in the two cycles after one
  wire recent_offer = c_valid_reg ? (c_offer || prev_offer_reg) : (prev_offer_reg || older_offer_reg);
  wire last_in_burst = c_valid_reg ? active_reg : prev_in_burst_reg;
  wire still_active = active_reg && !(c_valid_reg && remain_reg == LEN_ONE);

  wire start_next = b_valid_reg && !recent_offer && head_valid && head_is_zero;
  wire               late_next = b_valid_reg && !recent_offer && head_valid && head_is_late &&
      !still_active && !last_in_burst;

  // job record of the head
  reg [JOB_W-1:0] job_next;
  always @(*) begin
    job_next = {JOB_W{1'b0}};
    job_next[`HHB_CTL_JOB_TAG] = desc1[31:16];
    job_next[`HHB_CTL_JOB_CIC_R] = desc2[4:0];
    job_next[`HHB_CTL_JOB_HB] = desc2[6:5];
    job_next[`HHB_CTL_JOB_STEP] = desc3[23:0];
    job_next[`HHB_CTL_JOB_MOD] = desc2[9:8];
    job_next[`HHB_CTL_JOB_RATE] = desc2[11:10];
    job_next[`HHB_CTL_JOB_ZSEL] = desc2[13:12];
    job_next[`HHB_CTL_JOB_DEPTH] = desc2[16:14];
    job_next[`HHB_CTL_JOB_UW_LEN] = desc2[23:17];
    job_next[`HHB_CTL_JOB_SEARCH] = desc2[29:24];
    job_next[`HHB_CTL_JOB_NCW] = desc3[31:24];
    job_next[`HHB_CTL_JOB_PILOT_NP] = desc4[11:0];
    job_next[`HHB_CTL_JOB_PILOT_LP] = desc4[15:12];
    job_next[`HHB_CTL_JOB_UW] = head_uw;
    job_next[`HHB_CTL_JOB_TIM_K1] = tim_k1;
    job_next[`HHB_CTL_JOB_TIM_K2] = tim_k2;
    job_next[`HHB_CTL_JOB_AGC_K] = agc_k;
    job_next[`HHB_CTL_JOB_AGC_TARGET] = agc_level[15:0];
    job_next[`HHB_CTL_JOB_AGC_FLOOR] = agc_level[31:16];
    job_next[`HHB_CTL_JOB_PLL_K1] = pll_k1;
    job_next[`HHB_CTL_JOB_PLL_K2] = pll_k2;
    // a zero UW_THR in the descriptor takes the register
    job_next[`HHB_CTL_JOB_UW_THR] = (desc4[31:16] != 16'd0) ? desc4[31:16] : uw_threshold;
    job_next[`HHB_CTL_JOB_RING] = apsk_ring;
    job_next[`HHB_CTL_JOB_MAX_ITER] = decoder[5:0];
    job_next[`HHB_CTL_JOB_OFFSET] = decoder[11:8];
    job_next[`HHB_CTL_JOB_LATE] = late_next;
  end

  assign counter      = counter_reg;
  assign pop          = taken;
  assign m_smp_tvalid = c_valid_reg && !flush;
  assign m_smp_tdata  = c_data_reg;
  assign m_smp_sob    = sob;
  assign m_smp_eob    = !flush && (end_len_reg || (sob && active_reg));
  assign m_job_valid  = job_valid;
  assign m_job_data   = job_reg;
  assign burst_active = active_reg;

  // stage A
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg      <= 1'b0;
      a_data_reg       <= {IQ_W{1'b0}};
      counter_reg      <= {COUNT_W{1'b0}};
      sync_pending_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_axis_tvalid && !flush;
      a_data_reg  <= s_axis_tdata;
      if (s_axis_tvalid) begin
        // a sync in this cycle applies from the next valid sample on
        counter_reg      <= sync_pending_reg ? sync_value : counter_reg + 1'b1;
        sync_pending_reg <= sync;
      end else begin
        sync_pending_reg <= sync_pending_reg || sync;
      end
    end
  end

  // stage B
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg      <= 1'b0;
      b_data_reg       <= {IQ_W{1'b0}};
      b_head_valid_reg <= 1'b0;
      b_head_zero_reg  <= 1'b0;
      b_head_late_reg  <= 1'b0;
      b_next_valid_reg <= 1'b0;
      b_next_zero_reg  <= 1'b0;
      b_next_late_reg  <= 1'b0;
      b_shifted_reg    <= 1'b0;
    end else begin
      b_valid_reg      <= a_valid_reg && !flush;
      b_data_reg       <= a_data_reg;
      b_head_valid_reg <= (queue_level != {LEVEL_W{1'b0}}) && head_ready;
      b_head_zero_reg  <= head_zero;
      b_head_late_reg  <= !head_zero && !head_diff[COUNT_W-1];
      b_next_valid_reg <= (queue_level >= LEVEL_TWO) && next_ready;
      b_next_zero_reg  <= next_zero;
      b_next_late_reg  <= !next_zero && !next_diff[COUNT_W-1];
      b_shifted_reg    <= taken;
    end
  end

  // stage C
  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
      c_data_reg  <= {IQ_W{1'b0}};
      c_start_reg <= 1'b0;
      c_late_reg  <= 1'b0;
      c_ready_reg <= 1'b0;
      c_len_reg   <= {LEN_W{1'b0}};
    end else begin
      c_valid_reg <= b_valid_reg && !flush;
      c_data_reg  <= b_data_reg;
      c_start_reg <= start_next && !flush;
      c_late_reg  <= late_next && !flush;
      c_ready_reg <= m_job_ready && tim_job_ready && !flush;
      c_len_reg   <= burst_len;
    end
  end

  always @(posedge clk) begin
    if (start_next || late_next) begin
      job_reg <= job_next;
    end
  end

  // burst state
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg        <= 1'b0;
      remain_reg        <= {LEN_W{1'b0}};
      end_len_reg       <= 1'b0;
      prev_offer_reg    <= 1'b0;
      older_offer_reg   <= 1'b0;
      prev_in_burst_reg <= 1'b0;
    end else begin
      end_len_reg <= 1'b0;
      if (c_take) begin
        prev_offer_reg    <= c_offer;
        older_offer_reg   <= prev_offer_reg;
        prev_in_burst_reg <= sob || active_reg;
        if (sob) begin
          active_reg  <= (c_len_reg != LEN_ONE);
          remain_reg  <= c_len_reg - 1'b1;
          end_len_reg <= (c_len_reg == LEN_ONE);
        end else if (active_reg) begin
          remain_reg <= remain_reg - 1'b1;
          if (remain_reg == LEN_ONE) begin
            active_reg  <= 1'b0;
            end_len_reg <= 1'b1;
          end
        end
      end
    end
  end

endmodule
