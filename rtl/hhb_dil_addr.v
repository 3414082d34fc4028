module hhb_dil_addr (
    input  wire        clk,
    input  wire        clear,
    input  wire        step,
    input  wire [ 2:0] mod_bits,
    input  wire [ 5:0] cols,
    input  wire [ 5:0] long_cols,
    input  wire [10:0] rows,
    input  wire [10:0] sym_last,
    output wire [43:0] index,
    output wire        lead_bank,
    output wire        last,
    output wire        last_next
);

  localparam integer IDX_W = 11;
  localparam integer COL_W = 6;
  localparam integer SYM_W = 11;

  // column of bit 0, row, bank offsets of columns c0 and c0 + 1, symbol count
  reg  [COL_W-1:0] col_reg;
  reg  [IDX_W-1:0] row_reg;
  reg  [IDX_W-1:0] lead_reg;
  reg  [IDX_W-1:0] follow_reg;
  reg              parity_reg;
  reg  [SYM_W-1:0] sym_reg;
  reg              last_reg;

  // the m columns of a symbol are either all long or all short
  wire [IDX_W-1:0] length = rows + {{(IDX_W - 1) {1'b0}}, (col_reg < long_cols)};
  wire [IDX_W-1:0] length2 = {length[IDX_W-2:0], 1'b0};
  wire [COL_W-1:0] mod_cols = {3'd0, mod_bits};
  wire             row_wrap = (col_reg + mod_cols == cols);

  // sym_last is written only while clear is high and is never zero, so the
  // flag is cleared there instead of compared
  assign last = last_reg;
  assign last_next = (clear || (step && last_reg)) ? 1'b0 :
      step ? (sym_reg + 1'b1 == sym_last) : last_reg;
  assign lead_bank = parity_reg;
  assign index[0*IDX_W+:IDX_W] = lead_reg + row_reg;
  assign index[1*IDX_W+:IDX_W] = follow_reg + row_reg;
  assign index[2*IDX_W+:IDX_W] = lead_reg + length + row_reg;
  assign index[3*IDX_W+:IDX_W] = follow_reg + length + row_reg;

  always @(posedge clk) begin
    last_reg <= last_next;
    if (clear || (step && last_reg)) begin
      col_reg    <= {COL_W{1'b0}};
      row_reg    <= {IDX_W{1'b0}};
      lead_reg   <= {IDX_W{1'b0}};
      follow_reg <= {IDX_W{1'b0}};
      parity_reg <= 1'b0;
      sym_reg    <= {SYM_W{1'b0}};
    end else if (step) begin
      sym_reg <= sym_reg + 1'b1;
      if (row_wrap) begin
        col_reg    <= {COL_W{1'b0}};
        row_reg    <= row_reg + 1'b1;
        lead_reg   <= {IDX_W{1'b0}};
        follow_reg <= {IDX_W{1'b0}};
        parity_reg <= 1'b0;
      end else begin
        col_reg <= col_reg + mod_cols;
        case (mod_bits)
          3'd2: begin
            lead_reg   <= lead_reg + length;
            follow_reg <= follow_reg + length;
          end
          // c0 + 3 has the other parity, so the two offsets swap roles
          3'd3: begin
            lead_reg   <= follow_reg + length;
            follow_reg <= lead_reg + length2;
            parity_reg <= !parity_reg;
          end
          default: begin
            lead_reg   <= lead_reg + length2;
            follow_reg <= follow_reg + length2;
          end
        endcase
      end
    end
  end

endmodule
