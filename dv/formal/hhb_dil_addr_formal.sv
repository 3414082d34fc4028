module hhb_dil_addr_formal (
    input logic clk
);

  localparam int LLRS = 4;
  localparam int IDX_W = 11;
  localparam int KEY_W = 7;
  localparam int MAX_TOTAL = 96;

  typedef logic [KEY_W-1:0] table_t[MAX_TOTAL];

  // bank and bank offset of every serial position, straight from the
  // row-column definition: column c goes to bank c mod 2, and its rows follow
  // the earlier columns of that bank
  function automatic table_t reference(input int cols, input int total);
    table_t entries;
    int rows, long_cols, row, col, offset;
    rows = total / cols;
    long_cols = total % cols;
    for (int position = 0; position < MAX_TOTAL; position++) begin
      entries[position] = '0;
      if (position < total) begin
        row = position / cols;
        col = position % cols;
        offset = 0;
        for (int other = col % 2; other < col; other += 2) begin
          offset += rows + ((other < long_cols) ? 1 : 0);
        end
        entries[position] = {1'(col % 2), 6'(offset + row)};
      end
    end
    return entries;
  endfunction

  // keys of both banks that one codeword fills
  function automatic logic [2**KEY_W-1:0] filled(input int cols, input int total);
    table_t entries;
    logic [2**KEY_W-1:0] mask;
    entries = reference(cols, total);
    mask = '0;
    for (int position = 0; position < total; position++) begin
      mask[entries[position]] = 1'b1;
    end
    return mask;
  endfunction

  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // every m and d at codeword sizes 24, 48 and 96, each with its own walk; the
  // walk changes only on a step, so a step in every cycle covers every input
  // sequence
  for (genvar mod_sel = 0; mod_sel < 3; mod_sel++) begin : g_mod
    for (genvar depth_sel = 0; depth_sel < 8; depth_sel++) begin : g_depth
      for (genvar size_sel = 0; size_sel < 3; size_sel++) begin : g_size
        localparam int M = mod_sel + 2;
        localparam int COLS = M * (depth_sel + 1);
        localparam int TOTAL = 24 << size_sel;
        localparam int ROWS = TOTAL / COLS;
        localparam int LONG = TOTAL % COLS;
        localparam int SYMBOLS = TOTAL / M;
        localparam table_t EXPECTED = reference(COLS, TOTAL);
        localparam logic [2**KEY_W-1:0] FILLED = filled(COLS, TOTAL);

        if (COLS <= TOTAL) begin : g_case
          logic [43:0] index;
          logic lead_bank;
          logic last;
          logic [6:0] position_reg = '0;
          logic [IDX_W-1:0] llr_index[LLRS];
          logic [KEY_W-1:0] key[LLRS];

          hhb_dil_addr u_addr (
              .clk      (clk),
              .clear    (init_reg),
              .step     (!init_reg),
              .mod_bits (3'(M)),
              .cols     (6'(COLS)),
              .long_cols(6'(LONG)),
              .rows     (11'(ROWS)),
              .sym_last (11'(SYMBOLS - 1)),
              .index    (index),
              .lead_bank(lead_bank),
              .last     (last)
          );

          always_comb begin
            for (int i = 0; i < LLRS; i++) begin
              llr_index[i] = index[i*IDX_W+:IDX_W];
              key[i] = {lead_bank ^ i[0], llr_index[i][5:0]};
            end
          end

          always_ff @(posedge clk) begin
            if (!init_reg) begin
              position_reg <= last ? '0 : position_reg + 7'(M);
            end
          end

          // every LLR lands where the definition puts it and the last symbol
          // ends the codeword; the definition itself fills every bank offset
          // exactly once
          always_ff @(posedge clk) begin
            if (!init_reg) begin
              assert ($countones(FILLED) == TOTAL);
              assert (position_reg < 7'(TOTAL));
              assert (position_reg % 7'(M) == 7'd0);
              assert (last == (position_reg == 7'(TOTAL - M)));
              for (int i = 0; i < M; i++) begin
                assert (llr_index[i] < IDX_W'(TOTAL));
                assert (key[i] == EXPECTED[position_reg+7'(i)]);
              end
            end
          end
        end
      end
    end
  end

endmodule
