module hhb_dil_addr (
    input  wire        clk,
    input  wire        clear,
    input  wire        step,
    input  wire [ 2:0] mod_bits,
    input  wire [ 5:0] cols,
    input  wire [ 5:0] long_cols,
    input  wire [11:0] base_step,
    input  wire [47:0] rows_times,
    input  wire [10:0] sym_last,
    output wire [47:0] index,
    output wire        last
);

  localparam integer BANKS = 4;
  localparam integer IDX_W = 12;
  localparam integer COL_W = 6;
  localparam integer SYM_W = 11;

  // column of bit 0, row, start of that column and symbol in the codeword
  reg  [COL_W-1:0] col_reg;
  reg  [IDX_W-1:0] row_reg;
  reg  [IDX_W-1:0] base_reg;
  reg  [SYM_W-1:0] sym_reg;

  wire [COL_W-1:0] long_gap = (long_cols > col_reg) ? long_cols - col_reg : {COL_W{1'b0}};
  wire [COL_W-1:0] mod_cols = {3'd0, mod_bits};
  wire [COL_W-1:0] base_extra = (long_gap < mod_cols) ? long_gap : mod_cols;
  wire             row_wrap = (col_reg + mod_cols == cols);

  assign last = (sym_reg == sym_last);

  genvar bit_pos;
  generate
    for (bit_pos = 0; bit_pos < BANKS; bit_pos = bit_pos + 1) begin : g_index
      localparam [COL_W-1:0] POS = bit_pos;
      wire [COL_W-1:0] extra;

      if (bit_pos == 0) begin : g_first
        assign extra = {COL_W{1'b0}};
      end else begin : g_other
        assign extra = (long_gap < POS) ? long_gap : POS;
      end

      assign index[bit_pos*IDX_W+:IDX_W] = base_reg + row_reg + rows_times[bit_pos*IDX_W+:IDX_W] +
          {{(IDX_W - COL_W) {1'b0}}, extra};
    end
  endgenerate

  always @(posedge clk) begin
    if (clear || (step && last)) begin
      col_reg  <= {COL_W{1'b0}};
      row_reg  <= {IDX_W{1'b0}};
      base_reg <= {IDX_W{1'b0}};
      sym_reg  <= {SYM_W{1'b0}};
    end else if (step) begin
      sym_reg <= sym_reg + 1'b1;
      if (row_wrap) begin
        col_reg  <= {COL_W{1'b0}};
        row_reg  <= row_reg + 1'b1;
        base_reg <= {IDX_W{1'b0}};
      end else begin
        col_reg  <= col_reg + mod_cols;
        base_reg <= base_reg + base_step + {{(IDX_W - COL_W) {1'b0}}, base_extra};
      end
    end
  end

endmodule
