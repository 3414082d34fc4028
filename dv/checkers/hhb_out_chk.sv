`include "hhb_defs.vh"

module hhb_out_chk #(
    parameter int BUILD = `HHB_BUILD_HUB
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic s_dec_tready,
    input logic s_cw_tready,
    input logic s_job_valid,
    input logic s_job_ready,
    input logic [31:0] m_axis_tdata,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast,
    input logic [16:0] m_axis_tuser,
    input logic status_valid,
    input logic busy
);

  localparam int STATUS_WORDS = `HHB_STATUS_WORDS;
  localparam int ABORT_BIT = `HHB_ST0_ABORT;

  logic beat;
  assign beat = m_axis_tvalid && m_axis_tready;

  // AXI4-Stream master rules
  a_quiet_after_reset : assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid);
  a_hold_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(m_axis_tdata) && $stable(m_axis_tuser) && $stable(m_axis_tlast));
  a_last_is_status :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tlast |-> m_axis_tuser[16]);
  a_status_valid :
  assert property (@(posedge clk) disable iff (!rst_n) status_valid == (beat && m_axis_tlast));
  a_busy_when_offering :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> busy);

  // the input of the other build is never stalled
  logic other_ready;
  assign other_ready = (BUILD == `HHB_BUILD_HUB) ? s_cw_tready : s_dec_tready;
  a_other_ready : assert property (@(posedge clk) disable iff (!rst_n) other_ready);

  // status records: six words, TLAST on the last only, one tag throughout
  logic [2:0] status_index_reg;
  logic [15:0] status_tag_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_index_reg <= '0;
      status_tag_reg   <= '0;
    end else if (beat && m_axis_tuser[16]) begin
      status_index_reg <= m_axis_tlast ? 3'd0 : status_index_reg + 3'd1;
      if (status_index_reg == 3'd0) begin
        status_tag_reg <= m_axis_tuser[15:0];
      end
    end
  end
  a_last_on_word_five :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] |-> m_axis_tlast == (status_index_reg == 3'(STATUS_WORDS - 1)));
  a_record_not_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && status_index_reg != 3'd0 |-> m_axis_tuser[16] && m_axis_tuser[15:0] == status_tag_reg);
  a_word0_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] && status_index_reg == 3'd0 |-> m_axis_tdata[15:0] == m_axis_tuser[15:0]);

  // one status record per job taken, apart from records closed by the soft reset
  int jobs_taken;
  int records_sent;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_taken   <= 0;
      records_sent <= 0;
    end else begin
      if (s_job_valid && s_job_ready && !soft_rst) begin
        jobs_taken <= jobs_taken + 1;
      end
      if (beat && m_axis_tuser[16] && status_index_reg == 3'd0 && !m_axis_tdata[ABORT_BIT]) begin
        records_sent <= records_sent + 1;
      end
      if (soft_rst) begin
        jobs_taken   <= 0;
        records_sent <= 0;
      end
    end
  end
  a_record_has_job :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) records_sent <= jobs_taken);
  a_one_job_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) jobs_taken <= records_sent + 1);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tuser[16] && status_index_reg == 3'd0 && m_axis_tdata[ABORT_BIT]);
  c_stall : cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_back_to_back_status : cover property (@(posedge clk) disable iff (!rst_n) status_valid ##1 status_valid);

endmodule

bind hhb_out hhb_out_chk #(
    .BUILD(BUILD)
) u_hhb_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .soft_rst     (soft_rst),
    .s_dec_tready (s_dec_tready),
    .s_cw_tready  (s_cw_tready),
    .s_job_valid  (s_job_valid),
    .s_job_ready  (s_job_ready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser),
    .status_valid (status_valid),
    .busy         (busy)
);
