`include "hhb_defs.vh"

module hhb_ctl #(
    parameter integer BUILD = `HHB_BUILD_HUB
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [              11:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    // protection type has no meaning for this slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      s_apb_pready,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pslverr,
    input  wire [              31:0] s_axis_tdata,
    input  wire                      s_axis_tvalid,
    input  wire                      sync,
    output wire                      m_smp_tvalid,
    output wire [              31:0] m_smp_tdata,
    output wire                      m_smp_sob,
    output wire                      m_smp_eob,
    output wire                      m_job_valid,
    input  wire                      m_job_ready,
    output wire [`HHB_CTL_JOB_W-1:0] m_job_data,
    input  wire                      tim_job_ready,
    output wire                      soft_rst,
    input  wire [               6:0] unit_busy,
    input  wire                      ovf_sample,
    input  wire                      status_valid,
    input  wire [               3:0] status_flags,
    input  wire [               7:0] status_cw_fail,
    output wire                      irq
);

  localparam integer UNITS = 7;
  localparam integer LEVEL_W = 5;
  localparam integer START_W = 48;
  localparam integer QUEUE_DEPTH = 16;
  localparam integer PTR_W = 4;
  localparam integer DESC_WORDS = 10;
  localparam integer WORD_ADDR_W = 4;
  localparam integer RECORD_W = 32 * DESC_WORDS;

  wire [47:0] counter;
  wire [LEVEL_W-1:0] queue_level;
  wire queue_pop;
  wire burst_active;
  wire push;
  wire [RECORD_W-1:0] push_desc;
  wire store_busy;
  wire [WORD_ADDR_W-1:0] store_word;
  wire [47:0] sync_value;
  wire [31:0] tim_loop;
  wire [31:0] pll_loop;
  wire [15:0] agc_loop;
  wire [31:0] agc_level;
  wire [15:0] uw_threshold;
  wire [15:0] apsk_ring;
  wire [11:0] decoder;
  wire gain_start;
  wire gain_busy;
  wire [15:0] tim_k1;
  wire [15:0] tim_k2;
  wire [15:0] agc_k;
  wire [15:0] pll_k1;
  wire [15:0] pll_k2;
  wire head_ready;
  wire next_ready;
  wire [RECORD_W-1:0] head_words;
  wire [START_W-1:0] next_start;

  hhb_ctl_regs #(
      .BUILD  (BUILD),
      .UNITS  (UNITS),
      .LEVEL_W(LEVEL_W)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pslverr (s_apb_pslverr),
      .counter       (counter),
      .queue_level   (queue_level),
      .queue_pop     (queue_pop),
      .burst_active  (burst_active),
      .job_offered   (m_job_valid),
      .unit_busy     (unit_busy),
      .ovf_sample    (ovf_sample),
      .status_valid  (status_valid),
      .status_flags  (status_flags),
      .status_cw_fail(status_cw_fail),
      .soft_rst      (soft_rst),
      .push          (push),
      .push_desc     (push_desc),
      .store_busy    (store_busy),
      .store_word    (store_word),
      .sync_value    (sync_value),
      .tim_loop      (tim_loop),
      .pll_loop      (pll_loop),
      .agc_loop      (agc_loop),
      .agc_level     (agc_level),
      .uw_threshold  (uw_threshold),
      .apsk_ring     (apsk_ring),
      .decoder       (decoder),
      .gain_start    (gain_start),
      .gain_busy     (gain_busy),
      .tim_k1        (tim_k1),
      .tim_k2        (tim_k2),
      .agc_k         (agc_k),
      .pll_k1        (pll_k1),
      .pll_k2        (pll_k2),
      .irq           (irq)
  );

  hhb_ctl_queue #(
      .DEPTH      (QUEUE_DEPTH),
      .PTR_W      (PTR_W),
      .LEVEL_W    (LEVEL_W),
      .WORDS      (DESC_WORDS),
      .WORD_ADDR_W(WORD_ADDR_W),
      .WORD_W     (32),
      .START_W    (START_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (soft_rst),
      .push      (push),
      .push_words(push_desc),
      .pop       (queue_pop),
      .level     (queue_level),
      .store_busy(store_busy),
      .store_word(store_word),
      .head_ready(head_ready),
      .next_ready(next_ready),
      .head_words(head_words),
      .next_start(next_start)
  );

  hhb_ctl_issue #(
      .LEVEL_W (LEVEL_W),
      .RECORD_W(RECORD_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (soft_rst),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .sync         (sync),
      .sync_value   (sync_value),
      .counter      (counter),
      .queue_level  (queue_level),
      .head_ready   (head_ready),
      .next_ready   (next_ready),
      .head_words   (head_words),
      .next_start   (next_start),
      .pop          (queue_pop),
      .tim_k1       (tim_k1),
      .tim_k2       (tim_k2),
      .agc_k        (agc_k),
      .agc_level    (agc_level),
      .pll_k1       (pll_k1),
      .pll_k2       (pll_k2),
      .uw_threshold (uw_threshold),
      .apsk_ring    (apsk_ring),
      .decoder      (decoder),
      .m_smp_tvalid (m_smp_tvalid),
      .m_smp_tdata  (m_smp_tdata),
      .m_smp_sob    (m_smp_sob),
      .m_smp_eob    (m_smp_eob),
      .m_job_valid  (m_job_valid),
      .m_job_ready  (m_job_ready),
      .m_job_data   (m_job_data),
      .tim_job_ready(tim_job_ready),
      .burst_active (burst_active)
  );

  hhb_ctl_gain u_gain (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (gain_start),
      .tim_loop  (tim_loop),
      .pll_loop  (pll_loop),
      .agc_bnts  (agc_loop),
      .agc_target(agc_level[15:0]),
      .busy      (gain_busy),
      .tim_k1    (tim_k1),
      .tim_k2    (tim_k2),
      .agc_k     (agc_k),
      .pll_k1    (pll_k1),
      .pll_k2    (pll_k2)
  );

endmodule
