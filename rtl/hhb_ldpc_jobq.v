module hhb_ldpc_jobq #(
    parameter integer WIDTH = 117,
    parameter integer WORD_W = 32,
    parameter integer WORD_ADDR_W = 2,
    parameter integer ADDR_W = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire             not_empty
);

  // a job moves in and out one word per cycle, so the store is one deep narrow macro
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer COUNT_W = ADDR_W + 1;
  localparam integer WORDS = (WIDTH + WORD_W - 1) / WORD_W;
  localparam integer SERIAL_W = WORDS * WORD_W;
  localparam integer RAM_ADDR_W = ADDR_W + WORD_ADDR_W;
  localparam integer RAM_DEPTH = 1 << RAM_ADDR_W;
  localparam integer LAST_INDEX = WORDS - 1;
  localparam [WORD_ADDR_W-1:0] LAST_WORD = LAST_INDEX[WORD_ADDR_W-1:0];

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [WORD_ADDR_W-1:0] wr_word_reg;
  reg [WORD_ADDR_W-1:0] rd_word_reg;
  reg writing_reg;
  reg reading_reg;
  reg rd_valid_reg;
  reg rd_last_reg;
  reg head_valid_reg;
  reg [COUNT_W-1:0] stored_reg;
  reg [COUNT_W-1:0] total_reg;
  reg [SERIAL_W-1:0] wr_shift_reg;
  reg [SERIAL_W-1:0] rd_shift_reg;
  wire [WORD_W-1:0] rd_word;
  // verilator lint_off UNUSEDSIGNAL
  wire [WORD_W-1:0] unused_word;
  // verilator lint_on UNUSEDSIGNAL

  wire push = s_valid && s_ready;
  wire pop = head_valid_reg && m_ready;
  wire wr_done = writing_reg && (wr_word_reg == LAST_WORD);
  wire rd_start = (stored_reg != {COUNT_W{1'b0}}) && !reading_reg && !rd_valid_reg &&
      !head_valid_reg;
  wire rd_done = reading_reg && (rd_word_reg == LAST_WORD);

  // pointers and counts
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg     <= {ADDR_W{1'b0}};
      rd_ptr_reg     <= {ADDR_W{1'b0}};
      wr_word_reg    <= {WORD_ADDR_W{1'b0}};
      rd_word_reg    <= {WORD_ADDR_W{1'b0}};
      writing_reg    <= 1'b0;
      reading_reg    <= 1'b0;
      rd_valid_reg   <= 1'b0;
      rd_last_reg    <= 1'b0;
      head_valid_reg <= 1'b0;
      stored_reg     <= {COUNT_W{1'b0}};
      total_reg      <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        writing_reg <= 1'b1;
      end else if (wr_done) begin
        writing_reg <= 1'b0;
        wr_ptr_reg  <= wr_ptr_reg + 1'b1;
      end
      if (wr_done) begin
        wr_word_reg <= {WORD_ADDR_W{1'b0}};
      end else if (writing_reg) begin
        wr_word_reg <= wr_word_reg + 1'b1;
      end

      if (rd_start) begin
        reading_reg <= 1'b1;
      end else if (rd_done) begin
        reading_reg <= 1'b0;
        rd_ptr_reg  <= rd_ptr_reg + 1'b1;
      end
      if (rd_done) begin
        rd_word_reg <= {WORD_ADDR_W{1'b0}};
      end else if (reading_reg) begin
        rd_word_reg <= rd_word_reg + 1'b1;
      end
      rd_valid_reg <= reading_reg;
      rd_last_reg  <= rd_done;

      if (rd_last_reg) begin
        head_valid_reg <= 1'b1;
      end else if (pop) begin
        head_valid_reg <= 1'b0;
      end

      if (wr_done && !rd_start) begin
        stored_reg <= stored_reg + 1'b1;
      end else if (rd_start && !wr_done) begin
        stored_reg <= stored_reg - 1'b1;
      end

      if (push && !pop) begin
        total_reg <= total_reg + 1'b1;
      end else if (pop && !push) begin
        total_reg <= total_reg - 1'b1;
      end
    end
  end

  // word shifters
  always @(posedge clk) begin
    if (push) begin
      wr_shift_reg <= {{(SERIAL_W - WIDTH) {1'b0}}, s_data};
    end else if (writing_reg) begin
      wr_shift_reg <= {{WORD_W{1'b0}}, wr_shift_reg[SERIAL_W-1:WORD_W]};
    end
    if (rd_valid_reg) begin
      rd_shift_reg <= {rd_word, rd_shift_reg[SERIAL_W-1:WORD_W]};
    end
  end

  // 2,048 bits would be flops behind the RAM wrapper, which take more area than the
  // one unmasked macro, so the macro is used directly and every write is a whole word
  hhb_sram_2p #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (WORD_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .a_en   (writing_reg),
      .a_we   (1'b1),
      .a_addr ({wr_ptr_reg, wr_word_reg}),
      .a_wdata(wr_shift_reg[WORD_W-1:0]),
      .a_wmask({WORD_W{1'b1}}),
      .a_rdata(unused_word),
      .b_en   (reading_reg),
      .b_we   (1'b0),
      .b_addr ({rd_ptr_reg, rd_word_reg}),
      .b_wdata({WORD_W{1'b0}}),
      .b_wmask({WORD_W{1'b0}}),
      .b_rdata(rd_word)
  );

  assign s_ready   = !writing_reg && (total_reg != DEPTH[COUNT_W-1:0]);
  assign m_valid   = head_valid_reg;
  assign m_data    = rd_shift_reg[WIDTH-1:0];
  assign not_empty = (total_reg != {COUNT_W{1'b0}});

endmodule
