`include "hhb_defs.vh"

module hhb_out #(
    parameter integer BUILD = `HHB_BUILD_HUB
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       soft_rst,
    // only the input of the build in use is read, the other one is tied off
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       s_dec_tvalid,
    output wire                       s_dec_tready,
    input  wire [`HHB_DEC_BEAT_W-1:0] s_dec_tdata,
    input  wire [    `HHB_KIND_W-1:0] s_dec_tkind,
    input  wire                       s_cw_tvalid,
    output wire                       s_cw_tready,
    input  wire [ `HHB_CW_BEAT_W-1:0] s_cw_tdata,
    input  wire [    `HHB_KIND_W-1:0] s_cw_tkind,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    // the status record reads only the result fields of the job
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `HHB_DEC_JOB_W-1:0] s_job_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       s_tres_valid,
    output wire                       s_tres_ready,
    input  wire [               16:0] s_tres_data,
    input  wire                       s_kres_valid,
    output wire                       s_kres_ready,
    input  wire [               16:0] s_kres_data,
    output wire [               31:0] m_axis_tdata,
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire                       m_axis_tlast,
    output wire [               16:0] m_axis_tuser,
    output wire                       status_valid,
    output wire [                3:0] status_flags,
    output wire [                7:0] status_cw_fail,
    output wire                       busy
);

  localparam integer WORD_W = 32;
  localparam integer TAG_W = `HHB_TAG_W;
  localparam integer USER_W = 17;
  localparam integer FLAGS_W = 4;
  localparam integer FAIL_W = 8;
  // word, user, last, flags and failed count of one output entry
  localparam integer ENTRY_W = WORD_W + USER_W + 1 + FLAGS_W + FAIL_W;
  localparam [2:0] LAST_STATUS_WORD = `HHB_STATUS_WORDS - 1;
  localparam [7:0] CW_MAX = 8'hFF;

  // result records, value in [15:0] and flag in [16]
  localparam integer RES_W = 17;
  localparam integer RES_FLAG = 16;
  localparam integer RES_DEPTH = 16;
  localparam integer RES_LEVEL_W = 5;

  localparam integer FLAG_TRUNC = 2;
  localparam integer FLAG_OVF = 3;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DATA = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_STATUS = 2'd3;

  reg  [        1:0] state_reg;
  reg  [  TAG_W-1:0] tag_reg;
  reg  [        1:0] zsel_reg;
  reg  [        7:0] cw_count_reg;
  reg                abort_reg;
  reg                have_job_reg;
  reg  [        1:0] job_zsel_reg;
  reg  [        2:0] word_index_reg;

  // status fields kept from the job and the result records
  reg  [        3:0] flags_reg;
  reg  [       15:0] uw_metric_reg;
  reg  [       15:0] uw_pos_reg;
  reg  [       15:0] freq_coarse_reg;
  reg  [       15:0] freq_track_reg;
  reg  [       15:0] tim_rate_reg;
  reg  [       15:0] uw_frac_reg;
  reg  [       15:0] snr_reg;
  reg  [       15:0] amp_reg;
  reg  [        7:0] cw_fail_reg;
  reg  [        5:0] iter_max_reg;
  reg  [       15:0] iter_total_reg;

  // output register and skid entry
  reg                out_valid_reg;
  reg  [ENTRY_W-1:0] out_entry_reg;
  reg                skid_valid_reg;
  reg  [ENTRY_W-1:0] skid_entry_reg;

  wire               pack_word_valid;
  wire               pack_word_ready;
  wire [ WORD_W-1:0] pack_word_data;
  wire               pack_marker_valid;
  wire               pack_marker_ready;
  wire               pack_marker_eob;
  wire [       17:0] pack_marker_data;
  wire               pack_cw_done;
  wire               pack_busy;

  wire               entry_ready = !skid_valid_reg;
  wire               in_data = (state_reg == ST_DATA);
  wire               begun = in_data || (state_reg == ST_WAIT);

  // packer of the build
  generate
    if (BUILD == `HHB_BUILD_HUB) begin : g_hub
      hhb_out_pack_hub u_pack (
          .clk         (clk),
          .rst_n       (rst_n),
          .drop        (soft_rst),
          .enable      (in_data),
          .zsel        (zsel_reg),
          .s_tvalid    (s_dec_tvalid),
          .s_tready    (s_dec_tready),
          .s_tdata     (s_dec_tdata),
          .s_tkind     (s_dec_tkind),
          .word_valid  (pack_word_valid),
          .word_ready  (pack_word_ready),
          .word_data   (pack_word_data),
          .marker_valid(pack_marker_valid),
          .marker_ready(pack_marker_ready),
          .marker_eob  (pack_marker_eob),
          .marker_data (pack_marker_data),
          .cw_done     (pack_cw_done),
          .busy        (pack_busy)
      );
      assign s_cw_tready = 1'b1;
    end else begin : g_soft
      hhb_out_pack_soft u_pack (
          .clk         (clk),
          .rst_n       (rst_n),
          .drop        (soft_rst),
          .enable      (in_data),
          .zsel        (zsel_reg),
          .s_tvalid    (s_cw_tvalid),
          .s_tready    (s_cw_tready),
          .s_tdata     (s_cw_tdata),
          .s_tkind     (s_cw_tkind),
          .word_valid  (pack_word_valid),
          .word_ready  (pack_word_ready),
          .word_data   (pack_word_data),
          .marker_valid(pack_marker_valid),
          .marker_ready(pack_marker_ready),
          .marker_eob  (pack_marker_eob),
          .marker_data (pack_marker_data),
          .cw_done     (pack_cw_done),
          .busy        (pack_busy)
      );
      assign s_dec_tready = 1'b1;
    end
  endgenerate

  // markers: SOB opens a burst in idle, EOB closes it. The soft build gets its
  // job before the SOB and takes ZSEL from it, the hub build gets it after the
  // EOB and takes ZSEL from the SOB marker.
  wire job_first = (BUILD != `HHB_BUILD_HUB);
  wire sob_take = (state_reg == ST_IDLE) && !pack_marker_eob && (have_job_reg || !job_first);
  wire [1:0] sob_zsel = job_first ? job_zsel_reg : pack_marker_data[17:16];
  wire eob_take = in_data && pack_marker_eob;
  wire stray_eob = (state_reg == ST_IDLE) && pack_marker_eob;
  // a SOB without the EOB before it closes the open burst but stays queued
  wire sob_early = in_data && !pack_marker_eob && pack_marker_valid;

  assign pack_marker_ready = sob_take || eob_take || stray_eob;
  assign pack_word_ready = entry_ready;
  assign s_job_ready = soft_rst || (!have_job_reg && (state_reg != ST_STATUS));

  wire job_take = s_job_valid && s_job_ready && !soft_rst;
  wire status_word = (state_reg == ST_STATUS);

  // result records of hhb_tim and hhb_trk, emptied by the soft reset
  wire result_rst = !rst_n || soft_rst;
  wire tres_valid;
  wire [RES_W-1:0] tres_data;
  wire tres_room;
  wire kres_valid;
  wire [RES_W-1:0] kres_data;
  wire kres_room;
  // fill levels are not read, the ready flags of the FIFOs give the room
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RES_LEVEL_W-1:0] tres_level;
  wire [RES_LEVEL_W-1:0] kres_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // both records are taken in the cycle the status record begins
  wire result_pop = (state_reg == ST_WAIT) && !soft_rst && have_job_reg && tres_valid && kres_valid;

  hhb_fifo #(
      .WIDTH  (RES_W),
      .DEPTH  (RES_DEPTH),
      .LEVEL_W(RES_LEVEL_W)
  ) u_tres_fifo (
      .clk    (clk),
      .rst    (result_rst),
      .s_valid(s_tres_valid),
      .s_ready(tres_room),
      .s_data (s_tres_data),
      .m_valid(tres_valid),
      .m_ready(result_pop),
      .m_data (tres_data),
      .level  (tres_level)
  );

  hhb_fifo #(
      .WIDTH  (RES_W),
      .DEPTH  (RES_DEPTH),
      .LEVEL_W(RES_LEVEL_W)
  ) u_kres_fifo (
      .clk    (clk),
      .rst    (result_rst),
      .s_valid(s_kres_valid),
      .s_ready(kres_room),
      .s_data (s_kres_data),
      .m_valid(kres_valid),
      .m_ready(result_pop),
      .m_data (kres_data),
      .level  (kres_level)
  );

  assign s_tres_ready = soft_rst || tres_room;
  assign s_kres_ready = soft_rst || kres_room;

  // status words
  reg [WORD_W-1:0] status_data;
  always @(*) begin
    case (word_index_reg)
      3'd0: status_data = {cw_count_reg, 3'd0, abort_reg, flags_reg, tag_reg};
      3'd1: status_data = {uw_pos_reg, uw_metric_reg};
      3'd2: status_data = {freq_track_reg, freq_coarse_reg};
      3'd3: status_data = {uw_frac_reg, tim_rate_reg};
      3'd4: status_data = {amp_reg, snr_reg};
      default: status_data = {iter_total_reg, 2'd0, iter_max_reg, cw_fail_reg};
    endcase
  end

  wire entry_valid = status_word || (in_data && pack_word_valid);
  wire last_word = status_word && (word_index_reg == LAST_STATUS_WORD);
  wire [WORD_W-1:0] entry_word = status_word ? status_data : pack_word_data;
  wire [ENTRY_W-1:0] entry = {cw_fail_reg, flags_reg, last_word, status_word, tag_reg, entry_word};
  wire entry_fire = entry_valid && entry_ready;

  // control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      tag_reg        <= {TAG_W{1'b0}};
      zsel_reg       <= 2'd0;
      cw_count_reg   <= 8'd0;
      abort_reg      <= 1'b0;
      word_index_reg <= 3'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (pack_marker_valid && sob_take) begin
            tag_reg      <= pack_marker_data[TAG_W-1:0];
            zsel_reg     <= sob_zsel;
            cw_count_reg <= 8'd0;
            abort_reg    <= 1'b0;
            state_reg    <= ST_DATA;
          end
        end
        ST_DATA: begin
          if (soft_rst) begin
            abort_reg      <= 1'b1;
            word_index_reg <= 3'd0;
            state_reg      <= ST_STATUS;
          end else if ((pack_marker_valid && eob_take) || sob_early) begin
            state_reg <= ST_WAIT;
          end
          if (pack_cw_done && cw_count_reg != CW_MAX) begin
            cw_count_reg <= cw_count_reg + 1'b1;
          end
        end
        ST_WAIT: begin
          if (soft_rst) begin
            abort_reg      <= 1'b1;
            word_index_reg <= 3'd0;
            state_reg      <= ST_STATUS;
          end else if (result_pop) begin
            word_index_reg <= 3'd0;
            state_reg      <= ST_STATUS;
          end
        end
        default: begin
          if (entry_fire) begin
            word_index_reg <= word_index_reg + 1'b1;
            if (last_word) begin
              state_reg <= ST_IDLE;
            end
          end
        end
      endcase
    end
  end

  // one job is held per burst, from its transfer until the status begins
  always @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      have_job_reg <= 1'b0;
      job_zsel_reg <= 2'd0;
    end else if (job_take) begin
      have_job_reg <= 1'b1;
      job_zsel_reg <= s_job_data[`HHB_DEC_JOB_ZSEL];
    end else if (result_pop) begin
      have_job_reg <= 1'b0;
    end
  end

  // job and result fields, zero for a record closed by the soft reset
  always @(posedge clk) begin
    if (!rst_n || (begun && soft_rst)) begin
      flags_reg       <= 4'd0;
      uw_metric_reg   <= 16'd0;
      uw_pos_reg      <= 16'd0;
      freq_coarse_reg <= 16'd0;
      freq_track_reg  <= 16'd0;
      tim_rate_reg    <= 16'd0;
      uw_frac_reg     <= 16'd0;
      snr_reg         <= 16'd0;
      amp_reg         <= 16'd0;
      cw_fail_reg     <= 8'd0;
      iter_max_reg    <= 6'd0;
      iter_total_reg  <= 16'd0;
    end else if (job_take) begin
      flags_reg <= {
        s_job_data[`HHB_DEC_JOB_OVF],
        1'b0,
        s_job_data[`HHB_DEC_JOB_NO_UW],
        s_job_data[`HHB_DEC_JOB_LATE]
      };
      uw_metric_reg <= s_job_data[`HHB_DEC_JOB_UW_METRIC];
      uw_pos_reg <= s_job_data[`HHB_DEC_JOB_UW_POS];
      freq_coarse_reg <= s_job_data[`HHB_DEC_JOB_FREQ_COARSE];
      uw_frac_reg <= s_job_data[`HHB_DEC_JOB_UW_FRAC];
      snr_reg <= s_job_data[`HHB_DEC_JOB_SNR];
      amp_reg <= s_job_data[`HHB_DEC_JOB_AMP];
      cw_fail_reg <= s_job_data[`HHB_DEC_JOB_CW_FAIL];
      iter_max_reg <= s_job_data[`HHB_DEC_JOB_ITER_MAX];
      iter_total_reg <= s_job_data[`HHB_DEC_JOB_ITER_TOTAL];
    end else if (result_pop) begin
      flags_reg[FLAG_OVF] <= flags_reg[FLAG_OVF] || tres_data[RES_FLAG];
      flags_reg[FLAG_TRUNC] <= kres_data[RES_FLAG];
      freq_track_reg <= kres_data[RES_FLAG-1:0];
      tim_rate_reg <= tres_data[RES_FLAG-1:0];
    end
  end

  // output register with one skid entry, so that TREADY is never combinational
  wire out_free = !out_valid_reg || m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_entry_reg  <= {ENTRY_W{1'b0}};
      skid_valid_reg <= 1'b0;
      skid_entry_reg <= {ENTRY_W{1'b0}};
    end else if (out_free) begin
      if (skid_valid_reg) begin
        out_valid_reg  <= 1'b1;
        out_entry_reg  <= skid_entry_reg;
        skid_valid_reg <= 1'b0;
      end else begin
        out_valid_reg <= entry_fire;
        if (entry_fire) begin
          out_entry_reg <= entry;
        end
      end
    end else if (entry_fire) begin
      skid_valid_reg <= 1'b1;
      skid_entry_reg <= entry;
    end
  end

  wire out_last = out_entry_reg[WORD_W+USER_W];

  // the output register is cleared at the end of the first reset cycle, so the
  // valid is gated by rst_n to be low in that cycle too
  assign m_axis_tvalid = out_valid_reg && rst_n;
  assign m_axis_tdata = out_entry_reg[WORD_W-1:0];
  assign m_axis_tuser = out_entry_reg[WORD_W+USER_W-1:WORD_W];
  assign m_axis_tlast = out_last;
  // not gated by rst_n, because hhb_ctl counts no status while rst_n is low and
  // this output has only the reset-to-valid budget
  assign status_valid = out_valid_reg && m_axis_tready && out_last;
  assign status_flags = out_entry_reg[ENTRY_W-FAIL_W-1:ENTRY_W-FAIL_W-FLAGS_W];
  assign status_cw_fail = out_entry_reg[ENTRY_W-1:ENTRY_W-FAIL_W];

  assign busy = (state_reg != ST_IDLE) || out_valid_reg || skid_valid_reg || pack_busy ||
      tres_valid || kres_valid;

endmodule
