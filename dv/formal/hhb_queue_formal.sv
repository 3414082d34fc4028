module hhb_queue_formal (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic push,
    input logic pop
);

  localparam int DEPTH = 4;
  localparam int PTR_W = 2;
  localparam int LEVEL_W = 3;
  localparam int SEQ_W = 4;

  logic [LEVEL_W-1:0] level;
  logic [SEQ_W-1:0] head_start;
  logic [SEQ_W-1:0] next_start;
  logic [SEQ_W-1:0] head_body;
  logic [SEQ_W-1:0] head_uw;

  // every accepted push carries the next sequence number, so the n-th pop
  // must see number n: nothing lost, nothing duplicated, order kept
  logic [SEQ_W-1:0] pushed_reg;
  logic [SEQ_W-1:0] popped_reg;
  logic started_reg = 1'b0;

  logic push_accept;
  logic pop_accept;
  assign pop_accept = pop && !flush && (level != '0);
  assign push_accept = push && !flush;

  hhb_ctl_queue #(
      .DEPTH  (DEPTH),
      .PTR_W  (PTR_W),
      .LEVEL_W(LEVEL_W),
      .START_W(SEQ_W),
      .BODY_W (SEQ_W),
      .UW_W   (SEQ_W)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push      (push),
      .push_start(pushed_reg),
      .push_body (~pushed_reg),
      .push_uw   (pushed_reg ^ 4'h5),
      .pop       (pop),
      .level     (level),
      .head_start(head_start),
      .next_start(next_start),
      .head_body (head_body),
      .head_uw   (head_uw)
  );

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
    if (!rst_n || flush) begin
      pushed_reg <= '0;
      popped_reg <= '0;
    end else begin
      if (push_accept) pushed_reg <= pushed_reg + 1'b1;
      if (pop_accept) popped_reg <= popped_reg + 1'b1;
    end
  end

  always_comb begin
    if (!started_reg) assume (!rst_n);
    // the register block never pushes into a full queue without a pop
    assume (!(push && level == LEVEL_W'(DEPTH) && !pop_accept));
  end

  always_comb begin
    if (started_reg && rst_n) begin
      a_level : assert (SEQ_W'(level) == pushed_reg - popped_reg);
      if (level != '0) begin
        a_head_order : assert (head_start == popped_reg);
        a_head_body : assert (head_body == ~popped_reg);
        a_head_uw : assert (head_uw == (popped_reg ^ 4'h5));
      end
      if (level > LEVEL_W'(1)) begin
        a_next_order : assert (next_start == popped_reg + 1'b1);
      end
    end
  end

  // stored entries, so that the proof closes by induction
  always_comb begin
    if (started_reg && rst_n) begin
      a_pointers : assert (u_queue.wr_ptr_reg == u_queue.rd_ptr_reg + level[PTR_W-1:0]);
      a_bound : assert (level <= LEVEL_W'(DEPTH));
      for (int k = 0; k < DEPTH; k++) begin
        if (LEVEL_W'(k) < level) begin
          assert (u_queue.start_mem[u_queue.rd_ptr_reg+PTR_W'(k)] == popped_reg + SEQ_W'(k));
          assert (u_queue.body_mem[u_queue.rd_ptr_reg+PTR_W'(k)] == ~(popped_reg + SEQ_W'(k)));
          assert (u_queue.uw_mem[u_queue.rd_ptr_reg+PTR_W'(k)] == ((popped_reg + SEQ_W'(k)) ^ 4'h5));
        end
      end
    end
  end

endmodule
