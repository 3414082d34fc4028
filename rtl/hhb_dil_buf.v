module hhb_dil_buf #(
    parameter integer BANKS  = 4,
    parameter integer LANES  = 128,
    parameter integer LLR_W  = 6,
    parameter integer ROWS   = 48,
    parameter integer ROW_W  = 6,
    parameter integer LANE_W = 7
) (
    input  wire                         clk,
    input  wire [            BANKS-1:0] wr_en,
    input  wire [      BANKS*ROW_W-1:0] wr_row,
    input  wire [     BANKS*LANE_W-1:0] wr_lane,
    input  wire [      BANKS*LLR_W-1:0] wr_llr,
    input  wire                         rd_en,
    input  wire [            ROW_W-1:0] rd_row,
    output wire [BANKS*LANES*LLR_W-1:0] rd_data
);

  localparam integer LINE_W = LANES * LLR_W;
  localparam integer WORD_W = 64;
  localparam integer WORDS = LINE_W / WORD_W;

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [LANE_W-1:0] lane = wr_lane[bank*LANE_W+:LANE_W];
      wire [LLR_W-1:0] llr = wr_llr[bank*LLR_W+:LLR_W];
      wire [ROW_W-1:0] row = wr_row[bank*ROW_W+:ROW_W];
      reg [LINE_W-1:0] mask;
      integer index;

      // one lane of six bits, which may straddle two RAM words
      always @(*) begin
        mask = {LINE_W{1'b0}};
        for (index = 0; index < LANES; index = index + 1) begin
          if (lane == index[LANE_W-1:0]) begin
            mask[index*LLR_W+:LLR_W] = {LLR_W{1'b1}};
          end
        end
      end

      wire [LINE_W-1:0] line = {LANES{llr}};

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        wire [WORD_W-1:0] word_mask = mask[word*WORD_W+:WORD_W];

        hhb_ram_2p #(
            .DEPTH (ROWS),
            .WIDTH (WORD_W),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk    (clk),
            .wr_en  (wr_en[bank] && (word_mask != {WORD_W{1'b0}})),
            .wr_addr(row),
            .wr_data(line[word*WORD_W+:WORD_W]),
            .wr_mask(word_mask),
            .rd_en  (rd_en),
            .rd_addr(rd_row),
            .rd_data(rd_data[bank*LINE_W+word*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

endmodule
