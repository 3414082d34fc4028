`include "hhb_defs.vh"

module hhb_ctl_chk #(
    parameter int SOFT_RESET_CYCLES = `HHB_SOFT_RESET_CYCLES
) (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [11:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic s_apb_pready,
    input logic [31:0] s_apb_prdata,
    input logic s_apb_pslverr,
    input logic m_smp_tvalid,
    input logic m_smp_sob,
    input logic m_smp_eob,
    input logic m_job_valid,
    input logic m_job_ready,
    input logic tim_job_ready,
    input logic m_job_late,
    input logic soft_rst,
    input logic push,
    input logic pop,
    input logic [4:0] queue_level,
    input logic burst_active,
    input logic gain_start,
    input logic [79:0] gains
);

  logic access;
  assign access = s_apb_psel && s_apb_penable && s_apb_pready;

  // APB4 slave
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready);
  // only a write to a staging word or PUSH waits, and for at most ten cycles
  logic store_target;
  int   wait_cycles;
  assign store_target = s_apb_paddr[11:2] == 10'h01F ||
      (s_apb_paddr[11:2] >= 10'h010 && s_apb_paddr[11:2] <= 10'h019);

  a_pready_out_of_reset :
  assert property (@(posedge clk)
      rst_n && !(s_apb_psel && s_apb_penable && s_apb_pwrite && store_target) |-> s_apb_pready);

  always_ff @(posedge clk) begin
    if (!rst_n || !(s_apb_psel && s_apb_penable) || s_apb_pready) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  // the soft reset abandons the store in its first cycle
  a_no_wait_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst && $past(
      soft_rst
  ) |-> s_apb_pready);
  a_wait_bounded :
  assert property (@(posedge clk) wait_cycles <= 10);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_penable |=> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));
  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access);
  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite |-> s_apb_prdata == '0);

  // STATUS queue fields agree with the level of the setup cycle or the cycle before it
  function automatic logic queue_fields_match(logic [31:0] status, logic [4:0] level);
    return status[12:8] == level && status[2] == (level == 5'd16) && status[1] == (level == 5'd0);
  endfunction

  a_status_queue_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pwrite && s_apb_paddr[11:2] == 10'h002 |->
      queue_fields_match(
      s_apb_prdata, $past(queue_level)
  ) || queue_fields_match(
      s_apb_prdata, $past(queue_level, 2)
  ));

  // a refused push sets PSLVERR, an accepted one does not
  a_push_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> access && s_apb_pwrite && s_apb_paddr[11:2] == 10'h01F && !s_apb_pslverr);
  a_no_push_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |-> !push);

  // queue level and pops
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= 5'd16);
  a_pop_needs_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_level != 5'd0);
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) !soft_rst |=> queue_level == $past(
      queue_level
  ) + $past(
      push
  ) - $past(
      pop
  ));
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rst |=> queue_level == 5'd0);

  // markers and job offers, a job offered in cycle t is taken when both readies
  // were high in cycle t - 1
  logic ready_last;
  logic transfer;
  always_ff @(posedge clk) begin
    ready_last <= m_job_ready && tim_job_ready;
  end
  assign transfer = m_job_valid && ready_last;

  a_sob_with_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_smp_sob |-> m_smp_tvalid && transfer && !m_job_late);
  a_start_job_with_sob :
  assert property (@(posedge clk) disable iff (!rst_n) transfer && !m_job_late |-> m_smp_sob);
  a_late_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_job_valid && m_job_late |-> !m_smp_eob && !burst_active);
  a_pop_is_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) pop == transfer);
  a_offer_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) m_job_valid |=> !m_job_valid [* 2]);
  a_offer_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) m_job_valid |-> m_smp_tvalid);
  a_quiet_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_rst |-> !m_smp_tvalid && !m_job_valid && !m_smp_eob);
  a_soft_reset_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      soft_rst
  ) |-> soft_rst [* SOFT_RESET_CYCLES]);

  // The gain registers reset to the gains of the reset settings, so the calculation that rst_n
  // starts must leave them unchanged. A loop write ends the check until the next rst_n.
  logic rst_n_last;
  logic loop_written;
  always_ff @(posedge clk) begin
    rst_n_last <= rst_n;
    if (!rst_n) begin
      loop_written <= 1'b0;
    end else if (gain_start && rst_n_last) begin
      loop_written <= 1'b1;
    end
  end
  a_reset_gains_kept :
  assert property (@(posedge clk) rst_n && rst_n_last && !loop_written |-> $stable(gains));

  // every SOB is closed by exactly one EOB, unless a soft reset comes first
  logic open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || soft_rst) begin
      open_reg <= 1'b0;
    end else if (m_smp_sob) begin
      open_reg <= 1'b1;
    end else if (m_smp_eob) begin
      open_reg <= 1'b0;
    end
  end
  a_eob_closes_open :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst) m_smp_eob |-> open_reg);
  a_sob_closes_open :
  assert property (@(posedge clk) disable iff (!rst_n || soft_rst)
      m_smp_sob && open_reg |-> m_smp_eob);

  c_cut_burst :
  cover property (@(posedge clk) disable iff (!rst_n) m_smp_sob && m_smp_eob);
  c_late_pop :
  cover property (@(posedge clk) disable iff (!rst_n) transfer && m_job_late);
  c_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n) m_job_valid && !ready_last);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_level == 5'd16);
  c_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n) push && pop);

endmodule

// shadow of the descriptor queue: nothing lost, nothing duplicated, pops in push order
// the queue checker shares the file of its unit
/* verilator lint_off DECLFILENAME */
module hhb_ctl_queue_chk #(
    parameter int DEPTH = 16,
    parameter int WORDS = 10,
    parameter int WORD_ADDR_W = 4,
    parameter int WORD_W = 32,
    parameter int START_W = 48,
    parameter int LOAD_CYCLES = 24,
    parameter int DIRECT_READY = 1,
    parameter int POP_READY = 12,
    parameter int LOAD_SPACING = 10
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push_ok,
    input logic pop_ok,
    input logic [WORDS*WORD_W-1:0] push_words,
    input logic [4:0] level,
    input logic store_busy,
    input logic [WORD_ADDR_W-1:0] store_word,
    input logic head_ready,
    input logic next_ready,
    input logic [WORDS*WORD_W-1:0] head_words,
    input logic [START_W-1:0] next_start
);

  localparam int RECORD_W = WORDS * WORD_W;

  logic [RECORD_W-1:0] shadow[$];
  logic [RECORD_W-1:0] words_last;
  int unloaded_cycles;

  // first cycle in which each entry's record is loaded, -1 while no load has been started
  longint ready_at[$];
  longint last_load;
  longint now;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shadow.delete();
    end else begin
      if (pop_ok) begin
        void'(shadow.pop_front());
      end
      if (push_ok) begin
        shadow.push_back(push_words);
      end
    end
  end

  // predicted load times: a push at level 0 or 1 after the pop is loaded at once, and the entry
  // that a pop moves behind the head is read from the macro after the load before it
  always_ff @(posedge clk) begin
    now <= now + 1;
    if (!rst_n || flush) begin
      ready_at.delete();
      last_load <= -longint'(LOAD_SPACING);
    end else begin
      a_head_ready_time :
      assert (head_ready == (ready_at.size() > 0 && ready_at[0] >= 0 && ready_at[0] <= now));
      a_next_ready_time :
      assert (next_ready == (ready_at.size() > 1 && ready_at[1] >= 0 && ready_at[1] <= now));

      if (pop_ok) begin
        void'(ready_at.pop_front());
        if (ready_at.size() > 1) begin
          ready_at[1] = (now + POP_READY > last_load + LOAD_SPACING) ?
              now + POP_READY : last_load + LOAD_SPACING;
          last_load <= ready_at[1];
        end
      end
      if (push_ok) begin
        ready_at.push_back(ready_at.size() < 2 ? now + DIRECT_READY : -1);
      end
    end
  end

  // compare the loaded records with the shadow every cycle
  always_ff @(posedge clk) begin
    if (rst_n && !flush) begin
      a_level_matches : assert (level == 5'(shadow.size()));
      if (head_ready) begin
        a_head_exists : assert (shadow.size() > 0);
        if (shadow.size() > 0) begin
          a_head_words : assert (head_words == shadow[0]);
        end
      end
      if (next_ready) begin
        // the entry behind the head can be loaded while the head is still read from the macro
        a_next_exists : assert (shadow.size() > 1);
        if (shadow.size() > 1) begin
          a_next_start : assert (next_start == shadow[1][START_W-1:0]);
        end
      end
    end
  end

  // a staging word is stored before it changes
  always_ff @(posedge clk) begin
    words_last <= push_words;
    if (rst_n && !flush && store_busy) begin
      for (int k = 0; k < WORDS; k++) begin
        if (WORD_ADDR_W'(k) >= store_word) begin
          a_staging_held : assert (push_words[k*WORD_W+:WORD_W] == words_last[k*WORD_W+:WORD_W]);
        end
      end
    end
  end

  // the head is loaded within a bounded time
  always_ff @(posedge clk) begin
    if (!rst_n || flush || level == 0 || head_ready) begin
      unloaded_cycles <= 0;
    end else begin
      unloaded_cycles <= unloaded_cycles + 1;
    end
    a_head_loaded : assert (unloaded_cycles <= LOAD_CYCLES);
  end

  a_store_after_push :
  assert property (@(posedge clk) disable iff (!rst_n || flush) $rose(
      store_busy
  ) |-> $past(
      push_ok
  ));
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      push_ok && !pop_ok |-> level < 5'(DEPTH));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop_ok |-> level != 0);
  a_pop_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pop_ok |-> head_ready);

  c_next_before_head :
  cover property (@(posedge clk) disable iff (!rst_n || flush) next_ready && !head_ready);

  c_next_loading :
  cover property (@(posedge clk) disable iff (!rst_n || flush) pop_ok && level > 2 && !next_ready);

endmodule
/* verilator lint_on DECLFILENAME */

bind hhb_ctl hhb_ctl_chk u_hhb_ctl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .m_smp_tvalid (m_smp_tvalid),
    .m_smp_sob    (m_smp_sob),
    .m_smp_eob    (m_smp_eob),
    .m_job_valid  (m_job_valid),
    .m_job_ready  (m_job_ready),
    .tim_job_ready(tim_job_ready),
    .m_job_late   (m_job_data[`HHB_CTL_JOB_LATE]),
    .soft_rst     (soft_rst),
    .push         (push),
    .pop          (queue_pop),
    .queue_level  (queue_level),
    .burst_active (burst_active),
    .gain_start   (gain_start),
    .gains        ({tim_k1, tim_k2, agc_k, pll_k1, pll_k2})
);

bind hhb_ctl_queue hhb_ctl_queue_chk #(
    .DEPTH      (DEPTH),
    .WORDS      (WORDS),
    .WORD_ADDR_W(WORD_ADDR_W),
    .WORD_W     (WORD_W),
    .START_W    (START_W)
) u_hhb_ctl_queue_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push_ok   (push_ok),
    .pop_ok    (pop_ok),
    .push_words(push_words),
    .level     (level),
    .store_busy(store_busy),
    .store_word(store_word),
    .head_ready(head_ready),
    .next_ready(next_ready),
    .head_words(head_words),
    .next_start(next_start)
);
