`include "hhb_defs.vh"

module hhb_ldpc_chk #(
    parameter int GROUPS = 4,
    parameter int SLOTS = 2,
    parameter int ITER_W = 6,
    parameter int WINDOW_MAX = 31,
    parameter int BUSY_FALL = 0
) (
    input logic clk,
    input logic rst_n,
    input logic soft_rst,
    input logic unit_rst,
    input logic s_cw_tvalid,
    input logic s_cw_tready,
    input logic [`HHB_CW_BEAT_W-1:0] s_cw_tdata,
    input logic [`HHB_KIND_W-1:0] s_cw_tkind,
    input logic s_job_valid,
    input logic s_job_ready,
    input logic [`HHB_DIL_JOB_W-1:0] s_job_data,
    input logic m_job_valid,
    input logic m_job_ready,
    input logic [`HHB_DEC_JOB_W-1:0] m_job_data,
    input logic m_dec_tvalid,
    input logic m_dec_tready,
    input logic [`HHB_DEC_BEAT_W-1:0] m_dec_tdata,
    input logic [`HHB_KIND_W-1:0] m_dec_tkind,
    input logic busy,
    input logic loading_reg,
    input logic accept_first,
    input logic [GROUPS-1:0] alloc_mask,
    input logic alloc_slot,
    input logic [1:0] alloc_base,
    input logic [1:0] cur_rate_reg,
    input logic [ITER_W-1:0] cur_max_iter_reg,
    input logic wr_last_reg,
    input logic [GROUPS-1:0] wr_mask_reg,
    input logic wr_slot_reg,
    input logic ret_free,
    input logic [GROUPS-1:0] ret_mask,
    input logic [1:0] rq_base,
    input logic rq_slot,
    input logic rq_push,
    input logic rq_ready,
    input logic accept_sob,
    input logic job_held_ready,
    input logic job_in_valid,
    input logic [GROUPS*SLOTS-1:0] slot_idle,
    input logic [GROUPS*SLOTS-1:0] slot_done,
    input logic [GROUPS*SLOTS*ITER_W-1:0] slot_iter
);

  localparam int ENTRIES = GROUPS * SLOTS;
  localparam int QUEUE = 64;

  // the unit's registers leave reset one cycle after the inputs
  logic rst;
  assign rst = !rst_n || soft_rst || unit_rst;

  function automatic int layers(input logic [1:0] rate);
    case (rate)
      2'd0: return 12;
      2'd1: return 8;
      2'd2: return 6;
      default: return 4;
    endcase
  endfunction

  // completion bound in cycles after the last beat of a codeword is written
  function automatic int bound(input int rows, input int iterations);
    return (2 * rows * (iterations + 1) + 2) * WINDOW_MAX;
  endfunction

  // handshakes
  a_dec_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_dec_tvalid && !m_dec_tready |=> m_dec_tvalid && $stable(
      m_dec_tdata
  ) && $stable(
      m_dec_tkind
  ));
  a_job_out_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_job_valid && !m_job_ready |=> m_job_valid && $stable(
      m_job_data
  ));
  a_cw_in_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_cw_tvalid && !s_cw_tready |=> s_cw_tvalid && $stable(
      s_cw_tdata
  ) && $stable(
      s_cw_tkind
  ));
  a_job_in_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_job_valid && !s_job_ready |=> s_job_valid && $stable(
      s_job_data
  ));

  // readies low while either reset is asserted and in the cycle after, valids
  // from the second reset cycle to the cycle after
  a_reset_closed :
  assert property (@(posedge clk) rst |-> !s_cw_tready && !s_job_ready);
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n || soft_rst |=> !m_dec_tvalid && !m_job_valid);

  // whole codewords on the input
  a_whole_codewords :
  assert property (@(posedge clk) disable iff (rst)
      s_cw_tvalid && loading_reg |-> s_cw_tkind == `HHB_KIND_DATA);

  // every burst closed by its EOB before the next SOB
  logic in_burst;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_burst <= 1'b0;
    end else if (s_cw_tvalid && s_cw_tready && !loading_reg) begin
      if (s_cw_tkind == `HHB_KIND_SOB) begin
        in_burst <= 1'b1;
      end else if (s_cw_tkind == `HHB_KIND_EOB) begin
        in_burst <= 1'b0;
      end
    end
  end

  a_sob_outside_burst :
  assert property (@(posedge clk) disable iff (rst)
      s_cw_tvalid && s_cw_tkind == `HHB_KIND_SOB |-> !in_burst);

  // queues never overflow
  a_retire_queue_room :
  assert property (@(posedge clk) disable iff (rst) rq_push |-> rq_ready);
  a_job_room :
  assert property (@(posedge clk) disable iff (rst) accept_sob |-> job_held_ready && job_in_valid);

  // a codeword is loaded into free slots only
  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst)
      accept_first |-> ((alloc_mask & ~({slot_idle[6], slot_idle[4], slot_idle[2], slot_idle[0]} &
      {4{!alloc_slot}}) & ~({slot_idle[7], slot_idle[5], slot_idle[3], slot_idle[1]} &
      {4{alloc_slot}})) == '0));

  // per-slot codeword tracking
  logic [GROUPS-1:0] entry_mask[ENTRIES];
  int entry_rows[ENTRIES];
  int entry_limit[ENTRIES];
  int entry_age[ENTRIES];
  logic entry_decoding[ENTRIES];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_decoding[i] <= 1'b0;
        entry_age[i] <= 0;
      end
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (accept_first && alloc_mask[g] && (int'(alloc_slot) == k)) begin
            entry_mask[g*SLOTS+k]  <= alloc_mask;
            entry_rows[g*SLOTS+k]  <= layers(cur_rate_reg);
            entry_limit[g*SLOTS+k] <= int'(cur_max_iter_reg);
          end
          if (wr_last_reg && wr_mask_reg[g] && (int'(wr_slot_reg) == k)) begin
            entry_decoding[g*SLOTS+k] <= 1'b1;
            entry_age[g*SLOTS+k] <= 0;
          end else if (entry_decoding[g*SLOTS+k] && slot_done[g*SLOTS+k]) begin
            entry_decoding[g*SLOTS+k] <= 1'b0;
          end else if (entry_decoding[g*SLOTS+k]) begin
            entry_age[g*SLOTS+k] <= entry_age[g*SLOTS+k] + 1;
          end
        end
      end
    end
  end

  generate
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      for (genvar k = 0; k < SLOTS; k++) begin : g_slot
        localparam int I = g * SLOTS + k;
        logic [ITER_W-1:0] iterations;
        assign iterations = slot_iter[I*ITER_W+:ITER_W];

        // finishes within its iterations times layers plus latency
        a_completion :
        assert property (@(posedge clk) disable iff (rst)
            entry_decoding[I] && slot_done[I] |-> entry_age[I] <= bound(
            entry_rows[I], int'(iterations)
        ));
        a_completion_limit :
        assert property (@(posedge clk) disable iff (rst)
            entry_decoding[I] |-> entry_age[I] <= bound(
            entry_rows[I], entry_limit[I]
        ));
        a_iteration_limit :
        assert property (@(posedge clk) disable iff (rst)
            entry_decoding[I] && slot_done[I] |-> int'(iterations) <= entry_limit[I] &&
            iterations != '0);

        // lock step over the groups of one codeword, none of the others
        for (genvar h = 0; h < GROUPS; h++) begin : g_peer
          a_lock_step :
          assert property (@(posedge clk) disable iff (rst)
              entry_decoding[I] && entry_mask[I][h] && !slot_idle[h*SLOTS+k] |->
              slot_done[h*SLOTS+k] == slot_done[I]);
        end

        // an idle slot never reports a result
        a_idle_not_done :
        assert property (@(posedge clk) disable iff (rst) slot_idle[I] |-> !slot_done[I]);
      end
    end
  endgenerate

  // memory rules of the macros: one access per single-port cycle, no read of a word being written
  for (genvar g = 0; g < GROUPS; g++) begin : g_memory
    for (genvar k = 0; k < SLOTS; k++) begin : g_post
      a_post_one_access :
      assert property (@(posedge clk) disable iff (rst) $onehot0(
          {
            u_core.g_group[g].u_group.g_post[k].load_write,
            u_core.g_group[g].u_group.g_post[k].upd_write,
            u_core.g_group[g].u_group.g_post[k].min_read,
            u_core.g_group[g].u_group.g_post[k].hd_read
          }
      ));
    end

    a_sign_conflict :
    assert property (@(posedge clk) disable iff (rst)
        u_core.g_group[g].u_group.u_signs.wr_en && u_core.g_group[g].u_group.u_signs.rd_en |->
        u_core.g_group[g].u_group.u_signs.wr_addr != u_core.g_group[g].u_group.u_signs.rd_addr);
    a_minima_conflict :
    assert property (@(posedge clk) disable iff (rst)
        u_core.g_group[g].u_group.u_minima.wr_en && u_core.g_group[g].u_group.u_minima.rd_en |->
        u_core.g_group[g].u_group.u_minima.wr_addr != u_core.g_group[g].u_group.u_minima.rd_addr);
    a_qbuf_conflict :
    assert property (@(posedge clk) disable iff (rst)
        u_core.g_group[g].u_group.u_cnu.u_qbuf.wr_en && u_core.g_group[g].u_group.u_cnu.u_qbuf.rd_en |->
        u_core.g_group[g].u_group.u_cnu.u_qbuf.wr_addr != u_core.g_group[g].u_group.u_cnu.u_qbuf.rd_addr);
  end

  // the load and hard-decision selects rely on the base group's bits lying within every group
  for (genvar g = 0; g < GROUPS; g++) begin : g_base
    a_base_in_group :
    assert property (@(posedge clk) disable iff (rst)
        accept_first && alloc_mask[g] |-> (alloc_base & ~2'(g)) == 2'b00);
  end

  // a job entry is rewritten only after its job has left, and read only after it is written
  a_job_entry_apart :
  assert property (@(posedge clk) disable iff (rst)
      u_job_held.writing_reg && u_job_held.reading_reg |->
      u_job_held.wr_ptr_reg != u_job_held.rd_ptr_reg);
  a_job_before_sob :
  assert property (@(posedge clk) disable iff (rst)
      u_retire_queue.m_ready && u_retire_queue.m_data[1:0] == 2'd0 |-> u_job_held.m_valid);

  // the output queue always has room, as a beat is issued only with a place kept for it
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) u_out.s_valid |-> u_out.s_ready);

  // the search accumulates into its own registers, the update record changes at window ends only
  for (genvar g = 0; g < GROUPS; g++) begin : g_record
    a_update_record_hold :
    assert property (@(posedge clk) disable iff (rst) !u_core.win_end |=> $stable(
        u_core.g_group[g].u_group.u_cnu.upd_rec_reg
    ));
  end

  a_job_store_conflict :
  assert property (@(posedge clk) disable iff (rst)
      u_job_held.u_ram.a_en && u_job_held.u_ram.b_en |->
      u_job_held.u_ram.a_addr != u_job_held.u_ram.b_addr);

  // retirement in load order, none lost and none duplicated
  logic [2:0] load_order[QUEUE];
  int load_rows[QUEUE];
  int load_head;
  int load_tail;
  int data_beats;
  int column_reads;
  logic [15:0] eob_tag;
  int eobs_out;
  int jobs_out;

  logic [15:0] marker_tag[QUEUE];
  logic [`HHB_KIND_W-1:0] marker_kind[QUEUE];
  int marker_head;
  int marker_tail;

  logic beat_out;
  logic marker_in;
  assign beat_out = m_dec_tvalid && m_dec_tready;
  assign marker_in = s_cw_tvalid && s_cw_tready && !loading_reg &&
      (s_cw_tkind == `HHB_KIND_SOB || s_cw_tkind == `HHB_KIND_EOB);

  always_ff @(posedge clk) begin
    if (rst) begin
      load_head   <= 0;
      load_tail   <= 0;
      marker_head <= 0;
      marker_tail <= 0;
      data_beats  <= 0;
      column_reads <= 0;
      eobs_out    <= 0;
      jobs_out    <= 0;
    end else begin
      if (accept_first) begin
        load_order[load_tail%QUEUE] <= {alloc_base, alloc_slot};
        load_rows[load_tail%QUEUE] <= layers(cur_rate_reg);
        load_tail <= load_tail + 1;
      end
      if (ret_free) begin
        a_retire_order :
        assert (load_head < load_tail && load_order[load_head%QUEUE] == {rq_base, rq_slot});
        load_head <= load_head + 1;

        // one macro read per information column, none repeated while the output stalls
        a_column_read_once : assert (column_reads == 24 - load_rows[load_head%QUEUE]);
        column_reads <= 0;
      end else if (u_core.hd_en) begin
        column_reads <= column_reads + 1;
      end

      // every job leaves after its burst's EOB, with the tag of that EOB
      if (beat_out && m_dec_tkind == `HHB_KIND_EOB) begin
        eob_tag  <= m_dec_tdata[15:0];
        eobs_out <= eobs_out + 1;
      end
      if (m_job_valid && m_job_ready) begin
        a_job_after_eob : assert (jobs_out + 1 == eobs_out);
        a_job_tag : assert (m_job_data[`HHB_DEC_JOB_TAG] == eob_tag);
        jobs_out <= jobs_out + 1;
      end
      if (marker_in) begin
        marker_tag[marker_tail%QUEUE] <= s_cw_tdata[15:0];
        marker_kind[marker_tail%QUEUE] <= s_cw_tkind;
        marker_tail <= marker_tail + 1;
      end
      if (beat_out && (m_dec_tkind == `HHB_KIND_SOB || m_dec_tkind == `HHB_KIND_EOB)) begin
        a_marker_order :
        assert (marker_head < marker_tail && marker_tag[marker_head%QUEUE] == m_dec_tdata[15:0] &&
                marker_kind[marker_head%QUEUE] == m_dec_tkind && m_dec_tdata[127:18] == '0);
        marker_head <= marker_head + 1;
      end
      if (beat_out && m_dec_tkind == `HHB_KIND_DATA) begin
        data_beats <= data_beats + 1;
      end
      if (beat_out && m_dec_tkind == `HHB_KIND_CWE) begin
        a_cwe_beats : assert (data_beats == 24 - load_rows[(load_head-1)%QUEUE]);
        a_cwe_format :
        assert (m_dec_tdata[127:9] == '0 && m_dec_tdata[7:6] == '0 && m_dec_tdata[5:0] != '0);
        data_beats <= 0;
      end
      if (beat_out && (m_dec_tkind == `HHB_KIND_SOB || m_dec_tkind == `HHB_KIND_EOB)) begin
        a_no_partial : assert (data_beats == 0);
      end
    end
  end

  // a codeword is released only when every group it occupies is done
  a_release_done :
  assert property (@(posedge clk) disable iff (rst)
      ret_free |-> ((ret_mask & ~({slot_done[6], slot_done[4], slot_done[2], slot_done[0]} &
      {4{!rq_slot}}) & ~({slot_done[7], slot_done[5], slot_done[3], slot_done[1]} &
      {4{rq_slot}})) == '0));

  a_in_flight :
  assert property (@(posedge clk) disable iff (rst) load_tail - load_head <= ENTRIES);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst)
      !busy |-> !m_dec_tvalid && !m_job_valid && (&slot_idle));

  // occupancy seen at the ports
  int   jobs_held;
  int   markers_held;
  int   codewords_held;
  int   beat_index;
  int   quiet_cycles;
  logic cw_in;
  logic between_codewords;
  logic held;

  assign cw_in = s_cw_tvalid && s_cw_tready;
  assign between_codewords = (beat_index == 0);
  assign held = (jobs_held != 0) || (markers_held != 0) || (codewords_held != 0) || m_dec_tvalid;

  always_ff @(posedge clk) begin
    if (rst) begin
      jobs_held      <= 0;
      markers_held   <= 0;
      codewords_held <= 0;
      beat_index     <= 0;
    end else begin
      jobs_held <= jobs_held + int'(s_job_valid && s_job_ready) - int'(m_job_valid && m_job_ready);
      markers_held <= markers_held + int'(cw_in && between_codewords && (s_cw_tkind ==
          `HHB_KIND_SOB || s_cw_tkind == `HHB_KIND_EOB)) - int'(beat_out && (m_dec_tkind ==
          `HHB_KIND_SOB || m_dec_tkind == `HHB_KIND_EOB));
      codewords_held <= codewords_held + int'(cw_in && between_codewords &&
          s_cw_tkind == `HHB_KIND_DATA) - int'(beat_out && m_dec_tkind == `HHB_KIND_CWE);
      if (cw_in && (!between_codewords || s_cw_tkind == `HHB_KIND_DATA)) begin
        beat_index <= (beat_index == `HHB_BASE_COLS - 1) ? 0 : beat_index + 1;
      end
    end
  end

  // consecutive cycles with nothing held, saturating at the allowed lag
  always_ff @(posedge clk) begin
    if (rst || held) begin
      quiet_cycles <= 0;
    end else if (quiet_cycles < BUSY_FALL) begin
      quiet_cycles <= quiet_cycles + 1;
    end
  end

  // busy while a job, beat or codeword is held, and low at most BUSY_FALL cycles after
  a_busy_held :
  assert property (@(posedge clk) disable iff (rst) held |-> busy);
  a_busy_fall :
  assert property (@(posedge clk) disable iff (rst) !held && quiet_cycles >= BUSY_FALL |-> !busy);

endmodule

bind hhb_ldpc hhb_ldpc_chk u_hhb_ldpc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .soft_rst        (soft_rst),
    .unit_rst        (rst),
    .s_cw_tvalid     (s_cw_tvalid),
    .s_cw_tready     (s_cw_tready),
    .s_cw_tdata      (s_cw_tdata),
    .s_cw_tkind      (s_cw_tkind),
    .s_job_valid     (s_job_valid),
    .s_job_ready     (s_job_ready),
    .s_job_data      (s_job_data),
    .m_job_valid     (m_job_valid),
    .m_job_ready     (m_job_ready),
    .m_job_data      (m_job_data),
    .m_dec_tvalid    (m_dec_tvalid),
    .m_dec_tready    (m_dec_tready),
    .m_dec_tdata     (m_dec_tdata),
    .m_dec_tkind     (m_dec_tkind),
    .busy            (busy),
    .loading_reg     (loading_reg),
    .accept_first    (accept_first),
    .alloc_mask      (alloc_mask),
    .alloc_slot      (alloc_slot),
    .alloc_base      (alloc_base),
    .cur_rate_reg    (cur_rate_reg),
    .cur_max_iter_reg(cur_max_iter_reg),
    .wr_last_reg     (wr_last_reg),
    .wr_mask_reg     (wr_mask_reg),
    .wr_slot_reg     (wr_slot_reg),
    .ret_free        (ret_free),
    .ret_mask        (ret_mask),
    .rq_base         (rq_base),
    .rq_slot         (rq_slot),
    .rq_push         (rq_push),
    .rq_ready        (rq_ready),
    .accept_sob      (accept_sob),
    .job_held_ready  (job_held_ready),
    .job_in_valid    (job_in_valid),
    .slot_idle       (slot_idle),
    .slot_done       (slot_done),
    .slot_iter       (slot_iter)
);
