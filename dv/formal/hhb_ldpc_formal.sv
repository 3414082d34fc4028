module hhb_ldpc_formal (
    input logic       clk,
    input logic       rst,
    input logic       load_start,
    input logic       load_slot,
    input logic [5:0] load_max_iter,
    input logic       load_done,
    input logic       done_slot,
    input logic       free_start,
    input logic       free_slot,
    input logic       parity_zero_next,
    input logic       changed_any_next
);

  localparam int SLOTS = 2;
  localparam int LAYERS = 4;
  localparam int ITER_LIMIT = 2;
  localparam int EXTRA = 3;
  localparam int WINDOW = EXTRA + 1;
  localparam logic [1:0] RATE = 2'd3;
  localparam int AGE_W = 7;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_LOAD = 3'd1;
  localparam logic [2:0] ST_DECODE = 3'd2;
  localparam logic [2:0] ST_CHECK = 3'd3;
  localparam logic [2:0] ST_DONE = 3'd4;

  logic [5:0] win_count;
  logic win_parity;
  logic win_start;
  logic win_end;
  logic rec_load;
  logic [4:0] degree_max;
  logic [1:0] ok;
  logic [1:0] slot_idle;
  logic [1:0] slot_done;
  logic [3:0] slot_mode;
  logic [11:0] slot_iter;
  logic [1:0] slot_pass;
  logic min_valid;
  logic upd_issue;
  logic mn_rd_en;
  logic [7:0] mn_rd_addr;
  logic mn_wr_en;
  logic [7:0] mn_wr_addr;

  // the lane array's flags are free, registered as the lane array registers them
  logic parity_zero;
  logic changed_any;

  always_ff @(posedge clk) begin
    parity_zero <= parity_zero_next;
    changed_any <= !rst && changed_any_next;
  end

  hhb_ldpc_win #(
      .GROUPS(1),
      .EDGE_W(5),
      .COUNT_W(6),
      .WIN_EXTRA(EXTRA)
  ) u_win (
      .clk       (clk),
      .rst       (rst),
      .degree_max(degree_max),
      .count     (win_count),
      .parity    (win_parity),
      .win_start (win_start),
      .win_end   (win_end),
      .rec_load  (rec_load)
  );

  // a single group decides alone, as a Z = 32 codeword does
  hhb_ldpc_seq u_seq (
      .clk             (clk),
      .rst             (rst),
      .win_start       (win_start),
      .win_end         (win_end),
      .win_parity      (win_parity),
      .win_count       (win_count),
      .load_start      (load_start),
      .load_done       (load_done),
      .done_slot       (done_slot),
      .load_slot       (load_slot),
      .load_rate       (RATE),
      .load_zsel       (2'd0),
      .load_max_iter   (load_max_iter),
      .load_offset     (4'd0),
      .free_start      (free_start),
      .free_slot       (free_slot),
      .parity_zero     (parity_zero),
      .parity_zero_next(parity_zero_next),
      .changed_any     (changed_any),
      .changed_any_next(changed_any_next),
      .ok              (ok),
      .comb_ok         (ok),
      .degree_max      (degree_max),
      .min_valid       (min_valid),
      .min_edge        (),
      .min_col         (),
      .min_shift       (),
      .min_mode        (),
      .upd_issue       (upd_issue),
      .upd_issue_edge  (),
      .upd_valid       (),
      .upd_col         (),
      .upd_shift       (),
      .upd_mode        (),
      .min_sign_addr   (),
      .upd_sign_addr   (),
      .mn_rd_en        (mn_rd_en),
      .mn_rd_addr      (mn_rd_addr),
      .mn_wr_en        (mn_wr_en),
      .mn_wr_addr      (mn_wr_addr),
      .mn_word         (),
      .first_iter      (),
      .min_offset      (),
      .slot_idle       (slot_idle),
      .slot_done       (slot_done),
      .slot_mode       (slot_mode),
      .slot_iter       (slot_iter),
      .slot_pass       (slot_pass)
  );

  logic [2:0] state[SLOTS];
  assign state[0] = u_seq.g_slot[0].slot_state_reg;
  assign state[1] = u_seq.g_slot[1].slot_state_reg;

  // the top level loads free slots, completes loads it started and frees finished slots
  logic first_reg = 1'b1;
  always_ff @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (rst);
    if (!rst) begin
      if (load_start) assume (slot_idle[load_slot]);
      if (load_done) assume (state[done_slot] == ST_LOAD);
      if (load_start && load_done) assume (load_slot != done_slot);
      if (free_start) assume (slot_done[free_slot]);
      assume (load_max_iter >= 6'd1 && load_max_iter <= ITER_LIMIT);
    end
  end

  function automatic logic [AGE_W-1:0] bound(input logic [5:0] iterations);
    return AGE_W'((2 * LAYERS * (int'(iterations) + 1) + 2) * WINDOW);
  endfunction

  // windows never outgrow the pipeline of one layer
  always @(posedge clk) begin
    if (!rst) begin
      assert (degree_max <= 5'(WINDOW - EXTRA));
      assert (u_win.last_reg >= 6'(EXTRA - 1) && u_win.last_reg <= 6'(WINDOW - 1));
      assert (win_start || win_count <= u_win.last_reg);
      assert (win_count < 6'(WINDOW));
    end
  end

  // the minima fetched for the next search never share a word with those being written
  always @(posedge clk) begin
    if (!rst && mn_rd_en && mn_wr_en) assert (mn_rd_addr != mn_wr_addr);
  end

  // only slots holding a codeword are sequenced
  always @(posedge clk) begin
    if (!rst) begin
      if (min_valid) assert (state[win_parity] == ST_DECODE || state[win_parity] == ST_CHECK);
      if (upd_issue) assert (state[!win_parity] == ST_DECODE);
      if (u_seq.act_min_reg && !win_start) begin
        assert (state[win_parity] == ST_DECODE || state[win_parity] == ST_CHECK);
      end
      if (u_seq.act_upd_reg && !win_start) assert (state[!win_parity] == ST_DECODE);
    end
  end

  logic decoding[SLOTS];
  logic [AGE_W-1:0] age[SLOTS];
  logic [AGE_W-1:0] windows[SLOTS];
  logic [5:0] limit[SLOTS];

  generate
    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      logic [3:0] layer;
      logic [5:0] iter;
      logic pending;
      logic [AGE_W-1:0] progress;
      logic [AGE_W-1:0] check_progress;
      logic own_window;
      logic acting;

      assign layer = u_seq.g_slot[k].slot_layer_reg;
      assign iter = u_seq.g_slot[k].slot_iter_reg;
      assign pending = u_seq.g_slot[k].slot_pending_reg;
      assign progress = AGE_W'(2 * LAYERS * int'(iter) + 2 * int'(layer) + int'(pending));
      assign check_progress = AGE_W'(2 * LAYERS * int'(iter) + 2 * int'(layer));
      assign own_window = (win_parity == k);
      assign acting = own_window ? u_seq.act_min_reg : u_seq.act_upd_reg;

      // the stop flag leaves a flop and equals the condition on the slot's current state
      logic ok_now;
      assign ok_now = (state[k] == ST_CHECK) ?
          (u_seq.g_slot[k].slot_parity_ok_reg && parity_zero) :
          (u_seq.g_slot[k].slot_parity_ok_reg && !u_seq.g_slot[k].slot_changed_reg && !changed_any);

      always @(posedge clk) begin
        if (!rst) begin
          assert (ok[k] == ok_now);
          assert (slot_idle[k] == (state[k] == ST_IDLE));
          assert (slot_done[k] == (state[k] == ST_DONE));
        end
      end

      // cycles and window ends since the load finished
      always_ff @(posedge clk) begin
        if (rst) begin
          decoding[k] <= 1'b0;
          age[k] <= '0;
          windows[k] <= '0;
          limit[k] <= 6'd1;
        end else if (load_start && (int'(load_slot) == k)) begin
          limit[k] <= load_max_iter;
        end else if (load_done && (int'(done_slot) == k)) begin
          decoding[k] <= 1'b1;
          age[k] <= '0;
          windows[k] <= '0;
        end else if (decoding[k] && slot_done[k]) begin
          decoding[k] <= 1'b0;
        end else if (decoding[k]) begin
          age[k] <= age[k] + 1'b1;
          if (win_end) windows[k] <= windows[k] + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst) begin
          // completion within iterations times layers plus latency
          if (decoding[k] && slot_done[k]) begin
            assert (int'(age[k]) <= int'(bound(iter)));
            assert (iter >= 6'd1 && iter <= limit[k]);
          end
          if (decoding[k]) assert (int'(age[k]) <= int'(bound(limit[k])));

          // lemmas: context, age against windows, windows against progress
          if (decoding[k]) begin
            assert (state[k] == ST_DECODE || state[k] == ST_CHECK || state[k] == ST_DONE);
          end
          if (state[k] == ST_DECODE || state[k] == ST_CHECK) assert (decoding[k]);
          if (state[k] != ST_IDLE) begin
            assert (u_seq.g_slot[k].slot_rate_reg == RATE);
            assert (u_seq.g_slot[k].slot_max_iter_reg == limit[k]);
            assert (limit[k] >= 6'd1 && limit[k] <= 6'(ITER_LIMIT));
            assert (layer < 4'(LAYERS));
          end
          if (state[k] == ST_LOAD) assert (iter == '0 && layer == '0 && !pending);
          if (state[k] == ST_DECODE) assert (iter < limit[k]);
          if (state[k] == ST_CHECK) assert (iter == limit[k] && !pending);
          if (state[k] == ST_DONE) assert (iter >= 6'd1 && iter <= limit[k]);
          if (decoding[k]) begin
            assert (int'(age[k]) <= WINDOW * int'(windows[k]) + int'(win_count));
          end
          if (state[k] == ST_DECODE) begin
            assert (int'(windows[k]) <= int'(progress) + 2);
            if (pending) assert (!own_window && (win_start || acting));
            if (!pending && !own_window) assert (progress == '0 && windows[k] <= 1);
            if (!pending && own_window && !win_start && !acting) begin
              assert (progress == '0 && windows[k] == '0);
            end
          end
          if (state[k] == ST_CHECK) begin
            if (own_window) begin
              assert (int'(windows[k]) <= int'(check_progress) + 2);
              if (!win_start) assert (acting);
            end else begin
              assert (int'(windows[k]) <= int'(check_progress) + 1);
            end
          end
          if (state[k] == ST_DONE && decoding[k]) begin
            assert (int'(windows[k]) <= 2 * LAYERS * (int'(iter) + 1) + 1);
          end
        end
      end
    end
  endgenerate

  // a codeword that stops early and one that reaches the limit
  always @(posedge clk) begin
    if (!rst) begin
      cover (decoding[0] && slot_done[0] && slot_pass[0] && slot_iter[5:0] == 6'd1);
      cover (decoding[1] && slot_done[1] && !slot_pass[1] && slot_iter[11:6] == limit[1]);
    end
  end

endmodule
