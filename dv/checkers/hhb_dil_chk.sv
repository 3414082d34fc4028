`include "hhb_defs.vh"

module hhb_dil_chk (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic s_llr_tvalid,
    input logic s_llr_tready,
    input logic [`HHB_LLR_BEAT_W-1:0] s_llr_tdata,
    input logic [`HHB_KIND_W-1:0] s_llr_tkind,
    input logic s_job_valid,
    input logic s_job_ready,
    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`HHB_JOB_W-1:0] m_job_data,
    input logic m_cw_tvalid,
    input logic m_cw_tready,
    input logic [`HHB_CW_BEAT_W-1:0] m_cw_tdata,
    input logic [`HHB_KIND_W-1:0] m_cw_tkind,
    input logic busy,
    input logic sob_take,
    input logic sym_take,
    input logic [1:0] job_pending,
    input logic [1:0] job_count,
    input logic [1:0] full,
    input logic fill_buf,
    input logic [3:0] write_en,
    input logic [23:0] write_row,
    input logic [27:0] write_lane,
    input logic [1:0] write_zsel,
    input logic [2:0] write_mod,
    input logic event_push,
    input logic [1:0] event_type,
    input logic event_buf,
    input logic event_room,
    input logic read_en,
    input logic [5:0] read_row,
    input logic free_valid,
    input logic free_buf,
    input logic [1:0] inflight,
    input logic [2:0] out_level
);

  localparam int BANKS = 4;
  localparam int HALF_ROWS = 24;
  localparam int N_MAX = 3072;
  localparam logic [1:0] EV_CW = 2'd1;
  localparam logic [1:0] EV_EOB = 2'd2;

  logic rst;
  assign rst = !rst_n || soft_rst;

  // no transfer while either reset is asserted
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_llr_tready && !s_job_ready && !m_job_valid && !m_cw_tvalid);

  // handshakes hold until accepted
  a_cw_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_tvalid && !m_cw_tready |=>
      m_cw_tvalid && $stable(
      m_cw_tdata
  ) && $stable(
      m_cw_tkind
  ));
  a_job_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_job_valid && !m_job_ready |=> m_job_valid && $stable(
      m_job_data
  ));
  a_sob_has_job :
  assert property (@(posedge clk) disable iff (rst) sob_take |-> job_pending != 2'd0);
  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (rst) job_count <= 2'd2 && job_pending <= job_count);

  // buffer ownership and queues
  a_fill_free :
  assert property (@(posedge clk) disable iff (rst) sym_take |-> !full[fill_buf]);
  a_event_room :
  assert property (@(posedge clk) disable iff (rst) event_push |-> event_room);
  a_free_owned :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> full[free_buf]);
  a_out_credit :
  assert property (@(posedge clk) disable iff (rst) inflight + out_level <= 3'd4);
  a_read_row :
  assert property (@(posedge clk) disable iff (rst) read_en |-> read_row < 6'd48);

  // output markers alternate, DATA beats come in whole codewords
  logic in_burst;
  logic [4:0] beat_count;
  logic [15:0] open_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_burst   <= 1'b0;
      beat_count <= 5'd0;
      open_tag   <= 16'd0;
    end else if (m_cw_tvalid && m_cw_tready) begin
      if (m_cw_tkind == `HHB_KIND_SOB) begin
        in_burst <= 1'b1;
        open_tag <= m_cw_tdata[15:0];
      end else if (m_cw_tkind == `HHB_KIND_EOB) begin
        in_burst <= 1'b0;
      end else begin
        beat_count <= (beat_count == 5'd23) ? 5'd0 : beat_count + 5'd1;
      end
    end
  end

  a_kind_legal :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_tvalid |-> m_cw_tkind inside {`HHB_KIND_DATA, `HHB_KIND_SOB, `HHB_KIND_EOB});
  a_sob_outside :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_tvalid && m_cw_tkind == `HHB_KIND_SOB |-> !in_burst);
  a_data_inside :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_tvalid && m_cw_tkind == `HHB_KIND_DATA |-> in_burst);
  a_eob_whole :
  assert property (@(posedge clk) disable iff (rst)
      m_cw_tvalid && m_cw_tkind == `HHB_KIND_EOB |->
      in_burst && beat_count == 5'd0 && m_cw_tdata[15:0] == open_tag);
  a_busy :
  assert property (@(posedge clk) disable iff (rst) m_cw_tvalid || m_job_valid |-> busy);

  // every codeword index of a fill is written exactly once, which makes the
  // addressing a bijection for the burst's m, d and Z
  logic [N_MAX-1:0] written[0:1];
  logic [12:0] write_count[0:1];
  logic [BANKS-1:0] duplicate;
  logic [12:0] fill_count;
  logic [12:0] n_total;

  function automatic logic [12:0] codeword_index(input logic [5:0] row, input logic [6:0] lane,
                                                 input logic [1:0] zsel);
    logic [5:0] block;
    block = (row >= HALF_ROWS) ? row - HALF_ROWS : row;
    return (13'(block) << (5 + zsel)) + 13'(lane);
  endfunction

  always_comb begin
    n_total = 13'd768 << write_zsel;
    for (int bank = 0; bank < BANKS; bank++) begin
      duplicate[bank] = write_en[bank] && written[write_row[bank*6+:6]>=HALF_ROWS][
          codeword_index(write_row[bank*6+:6], write_lane[bank*7+:7], write_zsel)];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      written[0] <= '0;
      written[1] <= '0;
      write_count[0] <= '0;
      write_count[1] <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (write_en[bank]) begin
          written[write_row[bank*6+:6]>=HALF_ROWS][
              codeword_index(write_row[bank*6+:6], write_lane[bank*7+:7], write_zsel)] <= 1'b1;
        end
      end
      write_count[event_buf] <= write_count[event_buf] + 13'($countones(write_en));
      if (event_push && (event_type == EV_CW || event_type == EV_EOB)) begin
        written[event_buf] <= '0;
        write_count[event_buf] <= '0;
      end
    end
  end

  assign fill_count = write_count[event_buf];

  a_write_once :
  assert property (@(posedge clk) disable iff (rst) duplicate == '0);
  a_bank_per_bit :
  assert property (@(posedge clk) disable iff (rst)
      write_en != '0 |-> (write_en == 4'b0011 && write_mod == 3'd2) ||
      (write_en == 4'b0111 && write_mod == 3'd3) || (write_en == 4'b1111 && write_mod == 3'd4));
  a_codeword_complete :
  assert property (@(posedge clk) disable iff (rst)
      event_push && event_type == EV_CW |-> fill_count + 13'($countones(
      write_en
  )) == n_total);

  c_full_both :
  cover property (@(posedge clk) disable iff (rst) full == 2'b11);
  c_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_cw_tvalid && !m_cw_tready);

endmodule

bind hhb_dil hhb_dil_chk u_hhb_dil_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .soft_rst    (soft_rst),
    .s_llr_tvalid(s_llr_tvalid),
    .s_llr_tready(s_llr_tready),
    .s_llr_tdata (s_llr_tdata),
    .s_llr_tkind (s_llr_tkind),
    .s_job_valid (s_job_valid),
    .s_job_ready (s_job_ready),
    .m_job_valid (m_job_valid),
    .m_job_ready (m_job_ready),
    .m_job_data  (m_job_data),
    .m_cw_tvalid (m_cw_tvalid),
    .m_cw_tready (m_cw_tready),
    .m_cw_tdata  (m_cw_tdata),
    .m_cw_tkind  (m_cw_tkind),
    .busy        (busy),
    .sob_take    (sob_take),
    .sym_take    (sym_take),
    .job_pending (job_pending_reg),
    .job_count   (job_count_reg),
    .full        (full_reg),
    .fill_buf    (fill_buf_reg),
    .write_en    (c_en_reg),
    .write_row   (wr_row),
    .write_lane  (wr_lane),
    .write_zsel  (zsel_reg),
    .write_mod   (mod_reg),
    .event_push  (c_event_valid_reg),
    .event_type  (c_event_reg),
    .event_buf   (c_buf_reg),
    .event_room  (ev_room_flag),
    .read_en     (rd_en),
    .read_row    (rd_row),
    .free_valid  (free_valid),
    .free_buf    (free_buf),
    .inflight    (u_drain.inflight_reg),
    .out_level   (u_drain.out_level)
);
