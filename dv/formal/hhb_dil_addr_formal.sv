module hhb_dil_addr_formal (
    input logic clk,
    input logic step
);

  localparam int BANKS = 4;
  localparam int IDX_W = 12;

  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  // every m and d at codeword sizes 24 and 48, each with its own walk
  for (genvar mod_sel = 0; mod_sel < 3; mod_sel++) begin : g_mod
    for (genvar depth_sel = 0; depth_sel < 8; depth_sel++) begin : g_depth
      for (genvar size_sel = 0; size_sel < 2; size_sel++) begin : g_size
        localparam int M = mod_sel + 2;
        localparam int COLS = M * (depth_sel + 1);
        localparam int TOTAL = size_sel ? 48 : 24;
        localparam int ROWS = TOTAL / COLS;
        localparam int LONG = TOTAL % COLS;

        if (COLS <= TOTAL) begin : g_case
          logic [47:0] index;
          logic last;
          logic [TOTAL-1:0] written_reg = '0;
          logic [TOTAL-1:0] fresh;
          logic [IDX_W-1:0] lane_index[BANKS];

          hhb_dil_addr u_addr (
              .clk       (clk),
              .clear     (init_reg),
              .step      (step && !init_reg),
              .mod_bits  (3'(M)),
              .cols      (6'(COLS)),
              .long_cols (6'(LONG)),
              .base_step (12'(M * ROWS)),
              .rows_times({12'(3 * ROWS), 12'(2 * ROWS), 12'(ROWS), 12'd0}),
              .sym_last  (11'(TOTAL / M - 1)),
              .index     (index),
              .last      (last)
          );

          always_comb begin
            fresh = '0;
            for (int i = 0; i < BANKS; i++) begin
              lane_index[i] = index[i*IDX_W+:IDX_W];
              if (i < M && lane_index[i] < IDX_W'(TOTAL)) begin
                fresh[lane_index[i]] = 1'b1;
              end
            end
          end

          always_ff @(posedge clk) begin
            if (!init_reg && step) begin
              written_reg <= last ? '0 : (written_reg | fresh);
            end
          end

          // every index of a symbol lies in the codeword and is new, the
          // indices of a symbol differ, and the last symbol completes it
          always_ff @(posedge clk) begin
            if (!init_reg && step) begin
              for (int i = 0; i < M; i++) begin
                assert (lane_index[i] < IDX_W'(TOTAL));
                assert (!written_reg[lane_index[i]]);
                for (int j = 0; j < i; j++) begin
                  assert (lane_index[i] != lane_index[j]);
                end
              end
              if (last) begin
                assert ((written_reg | fresh) == '1);
              end
            end
          end
        end
      end
    end
  end

endmodule
