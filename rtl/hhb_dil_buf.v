module hhb_dil_buf #(
    parameter integer LLR_W = 6,
    parameter integer SLOTS = 8,
    parameter integer SLOT_W = 3,
    parameter integer WORDS = 256,
    parameter integer WORD_ADDR_W = 8
) (
    input  wire                              clk,
    input  wire                              wr_buf,
    input  wire [                       1:0] wr_en,
    input  wire [2*(WORD_ADDR_W+SLOT_W)-1:0] wr_index,
    input  wire [               2*LLR_W-1:0] wr_llr,
    input  wire                              rd_en,
    input  wire                              rd_buf,
    input  wire                              rd_bank,
    input  wire [           WORD_ADDR_W-1:0] rd_word,
    output wire [           SLOTS*LLR_W-1:0] rd_data
);

  localparam integer WORD_W = SLOTS * LLR_W;
  localparam integer INDEX_W = WORD_ADDR_W + SLOT_W;

  wire [WORD_W-1:0] bank_data   [0:3];
  reg               rd_buf_reg;
  reg               rd_bank_reg;
  reg  [WORD_W-1:0] rd_data_reg;

  // one macro per half and bank, so every port either writes or reads
  genvar half;
  genvar bank;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire [INDEX_W-1:0] index = wr_index[bank*INDEX_W+:INDEX_W];
        wire [LLR_W-1:0] llr = wr_llr[bank*LLR_W+:LLR_W];
        wire write = wr_en[bank] && (wr_buf == half);
        wire read = rd_en && (rd_buf == half) && (rd_bank == bank);
        wire [WORD_W-1:0] mask;
        genvar slot;

        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_mask
          assign mask[slot*LLR_W+:LLR_W] = {LLR_W{index[SLOT_W-1:0] == slot}};
        end

        hhb_ram_1p #(
            .DEPTH (WORDS),
            .WIDTH (WORD_W),
            .ADDR_W(WORD_ADDR_W)
        ) u_ram (
            .clk  (clk),
            .en   (write || read),
            .we   (write),
            .addr (write ? index[INDEX_W-1:SLOT_W] : rd_word),
            .wdata({SLOTS{llr}}),
            .wmask(mask),
            .rdata(bank_data[half*2+bank])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_buf_reg  <= rd_buf;
      rd_bank_reg <= rd_bank;
    end
  end

  // the macro's clock-to-output leaves room for the half and bank select only
  always @(posedge clk) begin
    if (rd_buf_reg) begin
      rd_data_reg <= rd_bank_reg ? bank_data[3] : bank_data[2];
    end else begin
      rd_data_reg <= rd_bank_reg ? bank_data[1] : bank_data[0];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
