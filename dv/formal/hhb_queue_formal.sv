module hhb_queue_formal (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push,
    input logic pop,
    input logic [2:0] stage_write
);

  localparam int DEPTH = 4;
  localparam int PTR_W = 2;
  localparam int LEVEL_W = 3;
  localparam int WORDS = 3;
  localparam int WORD_ADDR_W = 2;
  localparam int SEQ_W = 4;
  localparam int RECORD_W = WORDS * SEQ_W;

  // Word k of an entry with sequence number n holds n, ~n and n ^ 5. Every
  // accepted push carries the next number, so the n-th pop must see number n.
  function automatic logic [SEQ_W-1:0] word_of(int k, logic [SEQ_W-1:0] seq);
    return (k == 0) ? seq : (k == 1) ? ~seq : (seq ^ 4'h5);
  endfunction

  logic [LEVEL_W-1:0] level;
  logic store_busy;
  logic [WORD_ADDR_W-1:0] store_word;
  logic head_ready;
  logic next_ready;
  logic [RECORD_W-1:0] head_words;
  logic [SEQ_W-1:0] next_start;
  logic [RECORD_W-1:0] push_words;

  logic [SEQ_W-1:0] pushed_reg;
  logic [SEQ_W-1:0] popped_reg;
  logic [SEQ_W-1:0] stage_seq_reg[WORDS];
  logic started_reg = 1'b0;

  logic push_accept;
  logic pop_accept;
  assign pop_accept  = pop && !flush && (level != '0);
  assign push_accept = push && !flush;

  // staging words, each rewritten with the next number once the queue has stored it
  for (genvar k = 0; k < WORDS; k++) begin : g_stage
    assign push_words[k*SEQ_W+:SEQ_W] = word_of(k, stage_seq_reg[k]);
  end

  hhb_ctl_queue #(
      .DEPTH      (DEPTH),
      .PTR_W      (PTR_W),
      .LEVEL_W    (LEVEL_W),
      .WORDS      (WORDS),
      .WORD_ADDR_W(WORD_ADDR_W),
      .WORD_W     (SEQ_W),
      .START_W    (SEQ_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (push),
      .push_words(push_words),
      .pop       (pop),
      .level     (level),
      .store_busy(store_busy),
      .store_word(store_word),
      .head_ready(head_ready),
      .next_ready(next_ready),
      .head_words(head_words),
      .next_start(next_start)
  );

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n || flush) begin
      pushed_reg <= '0;
      popped_reg <= '0;
      for (int k = 0; k < WORDS; k++) stage_seq_reg[k] <= '0;
    end else begin
      if (push_accept) pushed_reg <= pushed_reg + 1'b1;
      if (pop_accept) popped_reg <= popped_reg + 1'b1;
      for (int k = 0; k < WORDS; k++) begin
        if (stage_write[k]) stage_seq_reg[k] <= pushed_reg;
      end
    end
  end

  // the register block: a push waits for the store and never overfills, a staging
  // word waits until it is stored, and the issue logic pops only a loaded head
  always_comb begin
    if (!started_reg) assume (!rst_n);
    assume (!(push && level == LEVEL_W'(DEPTH) && !pop_accept));
    assume (!(push && store_busy));
    assume (!(push && stage_write != '0));
    for (int k = 0; k < WORDS; k++) begin
      if (push) assume (stage_seq_reg[k] == pushed_reg);
      if (store_busy && WORD_ADDR_W'(k) >= store_word) assume (!stage_write[k]);
    end
    assume (!(pop && !head_ready));
  end

  always_comb begin
    if (started_reg && rst_n) begin
      a_level : assert (SEQ_W'(level) == pushed_reg - popped_reg);
      if (head_ready) begin
        a_head_order : assert (head_words[SEQ_W-1:0] == popped_reg);
        a_head_body : assert (head_words[2*SEQ_W-1:SEQ_W] == ~popped_reg);
        a_head_uw : assert (head_words[3*SEQ_W-1:2*SEQ_W] == (popped_reg ^ 4'h5));
      end
      if (next_ready) begin
        a_next_order : assert (next_start == popped_reg + 1'b1);
      end
    end
  end

  // invariants of the pointers, store, load and records, so that the proof closes by induction
  logic [PTR_W-1:0] arrive_position;
  logic [PTR_W-1:0] load_position;
  assign arrive_position = u_queue.arrive_slot_reg - u_queue.rd_ptr_reg;
  assign load_position = u_queue.load_slot_reg - u_queue.rd_ptr_reg;

  always_comb begin
    if (started_reg && rst_n) begin
      a_pointers : assert (u_queue.wr_ptr_reg == u_queue.rd_ptr_reg + level[PTR_W-1:0]);
      a_bound : assert (level <= LEVEL_W'(DEPTH));
      a_claimed : assert (u_queue.claimed_reg <= 2'd2 && LEVEL_W'(u_queue.claimed_reg) <= level);
      a_head_claimed : assert ((level == '0) || (u_queue.claimed_reg != 2'd0));
      a_ready_claimed : assert (!head_ready || u_queue.claimed_reg >= 2'd1);
      a_next_claimed : assert (!next_ready || u_queue.claimed_reg == 2'd2);
      if (store_busy) begin
        a_store_slot : assert (u_queue.store_slot_reg == u_queue.wr_ptr_reg - 1'b1);
        a_store_word : assert (store_word < WORD_ADDR_W'(WORDS));
        for (int k = 0; k < WORDS; k++) begin
          if (WORD_ADDR_W'(k) >= store_word) begin
            assert (stage_seq_reg[k] == pushed_reg - 1'b1);
          end
        end
      end
      if (u_queue.load_busy_reg) begin
        a_load_position : assert (load_position < PTR_W'(u_queue.claimed_reg));
        a_load_word : assert (u_queue.load_word_reg < WORD_ADDR_W'(WORDS));
        a_load_unready : assert ((load_position == '0) ? !head_ready : !next_ready);
      end
      if (store_busy && u_queue.load_busy_reg && u_queue.load_slot_reg == u_queue.store_slot_reg)
      begin
        a_load_behind_store : assert (u_queue.load_word_reg < store_word);
      end
      if (u_queue.arrive_valid_reg) begin
        a_arrive_word : assert (u_queue.arrive_word_reg < WORD_ADDR_W'(WORDS));
        a_arrive_position : assert (arrive_position < PTR_W'(u_queue.claimed_reg));
        a_arrive_data :
        assert (u_queue.read_word == word_of(
            int'(u_queue.arrive_word_reg), popped_reg + SEQ_W'(arrive_position)
        ));
        if (u_queue.load_busy_reg && u_queue.load_word_reg != '0) begin
          a_arrive_same_load :
          assert (u_queue.load_slot_reg == u_queue.arrive_slot_reg &&
                                       u_queue.load_word_reg == u_queue.arrive_word_reg + 1'b1);
        end else begin
          a_arrive_last : assert (u_queue.arrive_word_reg == WORD_ADDR_W'(WORDS - 1));
          if (u_queue.load_busy_reg) begin
            a_arrive_before_load : assert (u_queue.load_slot_reg == u_queue.arrive_slot_reg + 1'b1);
          end
        end
        if (arrive_position == '0) begin
          a_arrive_head_unready : assert (!head_ready);
        end else begin
          a_arrive_next_unready : assert (!next_ready);
        end
      end
      // an entry whose load has not ended holds the words that have arrived
      for (int k = 0; k < WORDS; k++) begin
        if (u_queue.arrive_valid_reg && WORD_ADDR_W'(k) < u_queue.arrive_word_reg) begin
          if (arrive_position == '0) begin
            assert (head_words[k*SEQ_W+:SEQ_W] == word_of(k, popped_reg));
          end else begin
            assert (u_queue.next_reg[k*SEQ_W+:SEQ_W] == word_of(k, popped_reg + 1'b1));
          end
        end
        if (next_ready) begin
          assert (u_queue.next_reg[k*SEQ_W+:SEQ_W] == word_of(k, popped_reg + 1'b1));
        end
      end
      // every stored word of a queued entry
      for (int e = 0; e < DEPTH; e++) begin
        for (int k = 0; k < WORDS; k++) begin
          if (LEVEL_W'(e) < level && !(store_busy && e == int'(level) - 1 &&
                                       WORD_ADDR_W'(k) >= store_word)) begin
            assert (u_queue.u_ram.g_flops.mem[{
              u_queue.rd_ptr_reg + PTR_W'(e), WORD_ADDR_W'(k)
            }] == word_of(k, popped_reg + SEQ_W'(e)));
          end
        end
      end
    end
  end

endmodule
