module hhb_ldpc_ram #(
    parameter integer WIDTH  = 1408,
    parameter integer ADDR_W = 5
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // a wide memory built from macro-sized wrappers
  localparam integer MACRO_W = 64;
  localparam integer MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer PADDED_W = MACROS * MACRO_W;
  localparam integer DEPTH = 1 << ADDR_W;

  wire [PADDED_W-1:0] wr_padded;
  // verilator lint_off UNUSEDSIGNAL
  // the padding bits of the last macro are never read
  wire [PADDED_W-1:0] rd_padded;
  // verilator lint_on UNUSEDSIGNAL

  genvar macro;
  generate
    assign wr_padded[WIDTH-1:0] = wr_data;
    if (PADDED_W > WIDTH) begin : g_pad
      assign wr_padded[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
    end

    for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_macro
      hhb_ram_2p #(
          .DEPTH (DEPTH),
          .WIDTH (MACRO_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_padded[macro*MACRO_W+:MACRO_W]),
          .wr_mask({MACRO_W{1'b1}}),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_padded[macro*MACRO_W+:MACRO_W])
      );
    end
  endgenerate

  assign rd_data = rd_padded[WIDTH-1:0];

endmodule
