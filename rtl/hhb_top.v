`include "hhb_defs.vh"

module hhb_top #(
    parameter integer BUILD = `HHB_BUILD_HUB
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,
    input  wire [31:0] s_axis_tdata,
    input  wire        s_axis_tvalid,
    input  wire        sync,
    output wire [31:0] m_axis_tdata,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire        m_axis_tlast,
    output wire [16:0] m_axis_tuser,
    output wire        irq
);

  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer IQ_W = `HHB_IQ_W;
  localparam integer LLR_BEAT_W = `HHB_LLR_BEAT_W;
  localparam integer CW_BEAT_W = `HHB_CW_BEAT_W;
  localparam integer DEC_BEAT_W = `HHB_DEC_BEAT_W;
  localparam integer UNITS = 7;

  // unit busy bits, in pipeline order
  localparam integer BUSY_RSMP = 0;
  localparam integer BUSY_TIM = 1;
  localparam integer BUSY_ACQ = 2;
  localparam integer BUSY_TRK = 3;
  localparam integer BUSY_DIL = 4;
  localparam integer BUSY_LDPC = 5;
  localparam integer BUSY_OUT = 6;

  wire                       soft_rst;
  wire [          UNITS-1:0] unit_busy;

  // input samples
  wire                       in_tvalid;
  wire [           IQ_W-1:0] in_tdata;
  wire                       in_sob;
  wire                       in_eob;

  // jobs
  wire                       ctl_job_valid;
  wire                       ctl_job_ready;
  wire [ `HHB_CTL_JOB_W-1:0] ctl_job_data;
  wire                       rsmp_job_valid;
  wire                       rsmp_job_ready;
  wire [`HHB_RSMP_JOB_W-1:0] rsmp_job_data;
  wire                       tim_job_valid;
  wire                       tim_job_ready;
  wire [ `HHB_TIM_JOB_W-1:0] tim_job_data;
  wire                       acq_job_valid;
  wire                       acq_job_ready;
  wire [ `HHB_ACQ_JOB_W-1:0] acq_job_data;
  wire                       trk_job_valid;
  wire                       trk_job_ready;
  wire [ `HHB_TRK_JOB_W-1:0] trk_job_data;
  wire                       dil_job_valid;
  wire                       dil_job_ready;
  // the soft build drops the decoder fields
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `HHB_DIL_JOB_W-1:0] dil_job_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       dec_job_valid;
  wire                       dec_job_ready;
  wire [ `HHB_DEC_JOB_W-1:0] dec_job_data;

  // resampled stream
  wire                       rsmp_tvalid;
  wire [           IQ_W-1:0] rsmp_tdata;
  wire [         KIND_W-1:0] rsmp_tkind;

  // matched stream and replay request
  wire                       mf_tvalid;
  wire                       mf_tready;
  wire [           IQ_W-1:0] mf_tdata;
  wire [         KIND_W-1:0] mf_tkind;
  wire                       uw_valid;
  wire                       uw_ready;
  wire                       uw_found;
  wire [               15:0] uw_pos;
  wire [               15:0] uw_frac;
  wire                       ovf_sample;

  // symbols
  wire                       sym_tvalid;
  wire                       sym_tready;
  wire [           IQ_W-1:0] sym_tdata;
  wire [         KIND_W-1:0] sym_tkind;

  // LLRs
  wire                       llr_tvalid;
  wire                       llr_tready;
  wire [     LLR_BEAT_W-1:0] llr_tdata;
  wire [         KIND_W-1:0] llr_tkind;

  // codewords
  wire                       cw_tvalid;
  wire                       cw_tready;
  // only one of the output unit's two inputs is used in a build
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       cw_tready_out;
  wire                       dec_tready_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      CW_BEAT_W-1:0] cw_tdata;
  wire [         KIND_W-1:0] cw_tkind;

  // decoded bits
  wire                       dec_tvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the soft build has no decoder to read it
  wire                       dec_tready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     DEC_BEAT_W-1:0] dec_tdata;
  wire [         KIND_W-1:0] dec_tkind;

  // end-of-burst results
  wire                       tim_res_valid;
  wire                       tim_res_ready;
  wire [               16:0] tim_res_data;
  wire                       trk_res_valid;
  wire                       trk_res_ready;
  wire [               16:0] trk_res_data;

  // status events
  wire                       status_valid;
  wire [                3:0] status_flags;
  wire [                7:0] status_cw_fail;

  hhb_ctl #(
      .BUILD(BUILD)
  ) u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_pready  (s_apb_pready),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pslverr (s_apb_pslverr),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tvalid (s_axis_tvalid),
      .sync          (sync),
      .m_smp_tvalid  (in_tvalid),
      .m_smp_tdata   (in_tdata),
      .m_smp_sob     (in_sob),
      .m_smp_eob     (in_eob),
      .m_job_valid   (ctl_job_valid),
      .m_job_ready   (ctl_job_ready),
      .m_job_data    (ctl_job_data),
      .tim_job_ready (rsmp_job_ready),
      .soft_rst      (soft_rst),
      .unit_busy     (unit_busy),
      .ovf_sample    (ovf_sample),
      .status_valid  (status_valid),
      .status_flags  (status_flags),
      .status_cw_fail(status_cw_fail),
      .irq           (irq)
  );

  hhb_rsmp u_rsmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_smp_tvalid(in_tvalid),
      .s_smp_tdata (in_tdata),
      .s_smp_sob   (in_sob),
      .s_smp_eob   (in_eob),
      .s_job_valid (ctl_job_valid),
      .s_job_ready (ctl_job_ready),
      .s_job_data  (ctl_job_data),
      .m_job_valid (rsmp_job_valid),
      .m_job_ready (rsmp_job_ready),
      .m_job_data  (rsmp_job_data),
      .m_smp_tvalid(rsmp_tvalid),
      .m_smp_tdata (rsmp_tdata),
      .m_smp_tkind (rsmp_tkind),
      .busy        (unit_busy[BUSY_RSMP])
  );

  hhb_tim u_tim (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_smp_tvalid(rsmp_tvalid),
      .s_smp_tdata (rsmp_tdata),
      .s_smp_tkind (rsmp_tkind),
      .s_job_valid (rsmp_job_valid),
      .s_job_ready (rsmp_job_ready),
      .s_job_data  (rsmp_job_data),
      .m_job_valid (tim_job_valid),
      .m_job_ready (tim_job_ready),
      .m_job_data  (tim_job_data),
      .m_mf_tvalid (mf_tvalid),
      .m_mf_tready (mf_tready),
      .m_mf_tdata  (mf_tdata),
      .m_mf_tkind  (mf_tkind),
      .m_res_valid (tim_res_valid),
      .m_res_ready (tim_res_ready),
      .m_res_data  (tim_res_data),
      .s_uw_valid  (uw_valid),
      .s_uw_ready  (uw_ready),
      .s_uw_found  (uw_found),
      .s_uw_pos    (uw_pos),
      .s_uw_frac   (uw_frac),
      .ovf_sample  (ovf_sample),
      .busy        (unit_busy[BUSY_TIM])
  );

  hhb_acq u_acq (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_mf_tvalid (mf_tvalid),
      .s_mf_tready (mf_tready),
      .s_mf_tdata  (mf_tdata),
      .s_mf_tkind  (mf_tkind),
      .s_job_valid (tim_job_valid),
      .s_job_ready (tim_job_ready),
      .s_job_data  (tim_job_data),
      .m_job_valid (acq_job_valid),
      .m_job_ready (acq_job_ready),
      .m_job_data  (acq_job_data),
      .m_uw_valid  (uw_valid),
      .m_uw_ready  (uw_ready),
      .m_uw_found  (uw_found),
      .m_uw_pos    (uw_pos),
      .m_uw_frac   (uw_frac),
      .m_sym_tvalid(sym_tvalid),
      .m_sym_tready(sym_tready),
      .m_sym_tdata (sym_tdata),
      .m_sym_tkind (sym_tkind),
      .busy        (unit_busy[BUSY_ACQ])
  );

  hhb_trk u_trk (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_sym_tvalid(sym_tvalid),
      .s_sym_tready(sym_tready),
      .s_sym_tdata (sym_tdata),
      .s_sym_tkind (sym_tkind),
      .s_job_valid (acq_job_valid),
      .s_job_ready (acq_job_ready),
      .s_job_data  (acq_job_data),
      .m_job_valid (trk_job_valid),
      .m_job_ready (trk_job_ready),
      .m_job_data  (trk_job_data),
      .m_llr_tvalid(llr_tvalid),
      .m_llr_tready(llr_tready),
      .m_llr_tdata (llr_tdata),
      .m_llr_tkind (llr_tkind),
      .m_res_valid (trk_res_valid),
      .m_res_ready (trk_res_ready),
      .m_res_data  (trk_res_data),
      .busy        (unit_busy[BUSY_TRK])
  );

  hhb_dil u_dil (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_rst    (soft_rst),
      .s_llr_tvalid(llr_tvalid),
      .s_llr_tready(llr_tready),
      .s_llr_tdata (llr_tdata),
      .s_llr_tkind (llr_tkind),
      .s_job_valid (trk_job_valid),
      .s_job_ready (trk_job_ready),
      .s_job_data  (trk_job_data),
      .m_job_valid (dil_job_valid),
      .m_job_ready (dil_job_ready),
      .m_job_data  (dil_job_data),
      .m_cw_tvalid (cw_tvalid),
      .m_cw_tready (cw_tready),
      .m_cw_tdata  (cw_tdata),
      .m_cw_tkind  (cw_tkind),
      .busy        (unit_busy[BUSY_DIL])
  );

  generate
    if (BUILD == `HHB_BUILD_HUB) begin : g_hub
      hhb_ldpc u_ldpc (
          .clk         (clk),
          .rst_n       (rst_n),
          .soft_rst    (soft_rst),
          .s_cw_tvalid (cw_tvalid),
          .s_cw_tready (cw_tready),
          .s_cw_tdata  (cw_tdata),
          .s_cw_tkind  (cw_tkind),
          .s_job_valid (dil_job_valid),
          .s_job_ready (dil_job_ready),
          .s_job_data  (dil_job_data),
          .m_job_valid (dec_job_valid),
          .m_job_ready (dec_job_ready),
          .m_job_data  (dec_job_data),
          .m_dec_tvalid(dec_tvalid),
          .m_dec_tready(dec_tready),
          .m_dec_tdata (dec_tdata),
          .m_dec_tkind (dec_tkind),
          .busy        (unit_busy[BUSY_LDPC])
      );
      assign dec_tready = dec_tready_out;
    end else begin : g_soft
      // the output unit takes codewords straight from the deinterleaver
      assign dec_job_valid = dil_job_valid;
      assign dil_job_ready = dec_job_ready;
      assign dec_job_data = {
        {(`HHB_DEC_JOB_W - `HHB_DIL_JOB_ONWARD_W) {1'b0}}, dil_job_data[`HHB_DIL_JOB_ONWARD]
      };
      assign dec_tvalid = 1'b0;
      assign dec_tdata = {DEC_BEAT_W{1'b0}};
      assign dec_tkind = `HHB_KIND_DATA;
      assign unit_busy[BUSY_LDPC] = 1'b0;
      assign cw_tready = cw_tready_out;
      assign dec_tready = dec_tready_out;
    end
  endgenerate

  hhb_out #(
      .BUILD(BUILD)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_rst      (soft_rst),
      .s_dec_tvalid  (dec_tvalid),
      .s_dec_tready  (dec_tready_out),
      .s_dec_tdata   (dec_tdata),
      .s_dec_tkind   (dec_tkind),
      .s_cw_tvalid   (cw_tvalid),
      .s_cw_tready   (cw_tready_out),
      .s_cw_tdata    (cw_tdata),
      .s_cw_tkind    (cw_tkind),
      .s_job_valid   (dec_job_valid),
      .s_job_ready   (dec_job_ready),
      .s_job_data    (dec_job_data),
      .s_tres_valid  (tim_res_valid),
      .s_tres_ready  (tim_res_ready),
      .s_tres_data   (tim_res_data),
      .s_kres_valid  (trk_res_valid),
      .s_kres_ready  (trk_res_ready),
      .s_kres_data   (trk_res_data),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .status_valid  (status_valid),
      .status_flags  (status_flags),
      .status_cw_fail(status_cw_fail),
      .busy          (unit_busy[BUSY_OUT])
  );

endmodule
