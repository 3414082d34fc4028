module hhb_ctl_queue #(
    parameter integer DEPTH       = 16,
    parameter integer PTR_W       = 4,
    parameter integer LEVEL_W     = 5,
    parameter integer WORDS       = 10,
    parameter integer WORD_ADDR_W = 4,
    parameter integer WORD_W      = 32,
    parameter integer START_W     = 48
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire                    push,
    input  wire [WORDS*WORD_W-1:0] push_words,
    input  wire                    pop,
    output wire [     LEVEL_W-1:0] level,
    output wire                    store_busy,
    output wire [ WORD_ADDR_W-1:0] store_word,
    output wire                    head_ready,
    output wire                    next_ready,
    output wire [WORDS*WORD_W-1:0] head_words,
    output wire [     START_W-1:0] next_start
);

  localparam integer RECORD_W = WORDS * WORD_W;
  localparam integer ADDR_W = PTR_W + WORD_ADDR_W;
  localparam integer SLOT_WORDS = 1 << WORD_ADDR_W;
  localparam [31:0] LAST_WORD_VALUE = WORDS - 1;
  localparam [WORD_ADDR_W-1:0] LAST_WORD = LAST_WORD_VALUE[WORD_ADDR_W-1:0];
  localparam [31:0] DEPTH_VALUE = DEPTH;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH_VALUE[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [1:0] CLAIMED_TWO = 2'd2;

  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;

  // entries from the head whose record is loaded or being loaded (0 to 2)
  reg [1:0] claimed_reg;

  // store of the staging words into the slot of the last push
  reg store_busy_reg;
  reg [WORD_ADDR_W-1:0] store_word_reg;
  reg [PTR_W-1:0] store_slot_reg;

  // load of a queued entry into the records
  reg load_busy_reg;
  reg [WORD_ADDR_W-1:0] load_word_reg;
  reg [PTR_W-1:0] load_slot_reg;
  reg arrive_valid_reg;
  reg [WORD_ADDR_W-1:0] arrive_word_reg;
  reg [PTR_W-1:0] arrive_slot_reg;

  // records of the head and the entry behind it
  reg [RECORD_W-1:0] head_reg;
  reg [RECORD_W-1:0] next_reg;
  reg head_ready_reg;
  reg next_ready_reg;

  wire [WORD_W-1:0] read_word;

  wire pop_ok = pop && !flush && (level_reg != {LEVEL_W{1'b0}});
  wire push_ok = push && !flush && ((level_reg != LEVEL_FULL) || pop_ok);
  wire [LEVEL_W-1:0] level_after_pop = level_reg - {{(LEVEL_W - 1) {1'b0}}, pop_ok};

  // a push that lands at the head or behind it is loaded from the staging words
  wire direct_head = push_ok && (level_after_pop == {LEVEL_W{1'b0}});
  wire direct_next = push_ok && (level_after_pop == LEVEL_ONE);

  wire load_free = !load_busy_reg || (load_word_reg == LAST_WORD);
  wire load_start = load_free && !flush && ({{(LEVEL_W - 2) {1'b0}}, claimed_reg} < level_reg) &&
      ((claimed_reg != CLAIMED_TWO) || pop_ok);

  wire [PTR_W-1:0] arrive_position = arrive_slot_reg - rd_ptr_reg;
  wire arrive_head = arrive_valid_reg && (arrive_position == {PTR_W{1'b0}});
  wire arrive_next = arrive_valid_reg && (arrive_position != {PTR_W{1'b0}});
  wire arrive_last = (arrive_word_reg == LAST_WORD);

  wire [WORDS-1:0] arrive_select;
  genvar index;
  generate
    for (index = 0; index < WORDS; index = index + 1) begin : g_select
      assign arrive_select[index] = (arrive_word_reg == index);
    end
  endgenerate

  wire [WORD_W-1:0] store_data = push_words[store_word_reg*WORD_W+:WORD_W];

  assign level      = level_reg;
  assign store_busy = store_busy_reg;
  assign store_word = store_word_reg;
  assign head_ready = head_ready_reg;
  assign next_ready = next_ready_reg;
  assign head_words = head_reg;
  assign next_start = next_reg[START_W-1:0];

  // a load reads a word only in a cycle after the store has written it
  hhb_ram_2p #(
      .DEPTH    (DEPTH * SLOT_WORDS),
      .WIDTH    (WORD_W),
      .ADDR_W   (ADDR_W),
      .FULL_WORD(1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (store_busy_reg),
      .wr_addr({store_slot_reg, store_word_reg}),
      .wr_data(store_data),
      .wr_mask({WORD_W{1'b1}}),
      .rd_en  (load_busy_reg),
      .rd_addr({load_slot_reg, load_word_reg}),
      .rd_data(read_word)
  );

  // pointers and level
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg  <= {PTR_W{1'b0}};
      rd_ptr_reg  <= {PTR_W{1'b0}};
      level_reg   <= {LEVEL_W{1'b0}};
      claimed_reg <= 2'd0;
    end else begin
      if (push_ok) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop_ok) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push_ok && !pop_ok) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop_ok && !push_ok) begin
        level_reg <= level_reg - 1'b1;
      end
      claimed_reg <= claimed_reg - {1'b0, pop_ok} + {1'b0, load_start || direct_head || direct_next};
    end
  end

  // store, one word per cycle from the access cycle of the push on
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      store_busy_reg <= 1'b0;
      store_word_reg <= {WORD_ADDR_W{1'b0}};
      store_slot_reg <= {PTR_W{1'b0}};
    end else if (push_ok) begin
      store_busy_reg <= 1'b1;
      store_word_reg <= {WORD_ADDR_W{1'b0}};
      store_slot_reg <= wr_ptr_reg;
    end else if (store_busy_reg) begin
      store_busy_reg <= (store_word_reg != LAST_WORD);
      store_word_reg <= store_word_reg + 1'b1;
    end
  end

  // load, one word per cycle, the next load starting with the last read of the one before
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      load_busy_reg    <= 1'b0;
      load_word_reg    <= {WORD_ADDR_W{1'b0}};
      load_slot_reg    <= {PTR_W{1'b0}};
      arrive_valid_reg <= 1'b0;
      arrive_word_reg  <= {WORD_ADDR_W{1'b0}};
      arrive_slot_reg  <= {PTR_W{1'b0}};
    end else begin
      arrive_valid_reg <= load_busy_reg;
      arrive_word_reg  <= load_word_reg;
      arrive_slot_reg  <= load_slot_reg;
      if (load_start) begin
        load_busy_reg <= 1'b1;
        load_word_reg <= {WORD_ADDR_W{1'b0}};
        load_slot_reg <= rd_ptr_reg + {{(PTR_W - 2) {1'b0}}, claimed_reg};
      end else if (load_busy_reg) begin
        load_busy_reg <= (load_word_reg != LAST_WORD);
        load_word_reg <= load_word_reg + 1'b1;
      end
    end
  end

  // records
  integer word;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_ready_reg <= 1'b0;
      next_ready_reg <= 1'b0;
    end else if (pop_ok) begin
      head_ready_reg <= next_ready_reg || (arrive_next && arrive_last) || direct_head;
      next_ready_reg <= direct_next;
    end else begin
      head_ready_reg <= head_ready_reg || (arrive_head && arrive_last) || direct_head;
      next_ready_reg <= next_ready_reg || (arrive_next && arrive_last) || direct_next;
    end
  end

  always @(posedge clk) begin
    if (pop_ok) begin
      head_reg <= direct_head ? push_words : next_reg;
      for (word = 0; word < WORDS; word = word + 1) begin
        if (arrive_next && arrive_select[word]) begin
          head_reg[word*WORD_W+:WORD_W] <= read_word;
        end
      end
      if (direct_next) begin
        next_reg <= push_words;
      end
    end else begin
      if (direct_head) begin
        head_reg <= push_words;
      end
      if (direct_next) begin
        next_reg <= push_words;
      end
      for (word = 0; word < WORDS; word = word + 1) begin
        if (arrive_head && arrive_select[word]) begin
          head_reg[word*WORD_W+:WORD_W] <= read_word;
        end
        if (arrive_next && arrive_select[word]) begin
          next_reg[word*WORD_W+:WORD_W] <= read_word;
        end
      end
    end
  end

endmodule
