module hhb_ldpc_group #(
    parameter integer SLOTS = 2,
    parameter integer GROUP_LANES = 32,
    parameter integer P_W = 8,
    parameter integer COL_W = 5,
    parameter integer ITER_W = 6,
    parameter integer OFFSET_W = 4,
    parameter integer EDGE_W = 5,
    parameter integer SHIFT_W = 7,
    parameter integer LAYER_W = 4,
    parameter integer COUNT_W = 6
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         win_start,
    input  wire                         win_end,
    input  wire                         win_parity,
    input  wire [          COUNT_W-1:0] win_count,
    input  wire                         rec_load,
    input  wire                         load_start,
    input  wire                         load_slot,
    input  wire [                  1:0] load_rate,
    input  wire [                  1:0] load_zsel,
    input  wire [           ITER_W-1:0] load_max_iter,
    input  wire [         OFFSET_W-1:0] load_offset,
    input  wire                         wr_valid,
    input  wire                         wr_slot,
    input  wire [            COL_W-1:0] wr_col,
    input  wire [  GROUP_LANES*P_W-1:0] wr_data,
    input  wire                         wr_last,
    input  wire                         free_start,
    input  wire                         free_slot,
    input  wire                         hd_en,
    input  wire [            COL_W-1:0] hd_col,
    input  wire [  GROUP_LANES*P_W-1:0] rot_data,
    input  wire [  GROUP_LANES*P_W-1:0] inv_data,
    input  wire [          3*SLOTS-1:0] peer_ok,
    output wire [            SLOTS-1:0] ok,
    output wire [           EDGE_W-1:0] degree_max,
    output wire [          SHIFT_W-1:0] min_shift,
    output wire [                  1:0] min_mode,
    output wire [          SHIFT_W-1:0] upd_shift,
    output wire [                  1:0] upd_mode,
    output wire [  GROUP_LANES*P_W-1:0] post_data,
    output wire [  GROUP_LANES*P_W-1:0] upd_out,
    output wire [SLOTS*GROUP_LANES-1:0] hd_data,
    output wire [            SLOTS-1:0] slot_idle,
    output wire [            SLOTS-1:0] slot_done,
    output wire [     SLOTS*ITER_W-1:0] slot_iter,
    output wire [            SLOTS-1:0] slot_pass
);

  localparam integer GROUP_W = GROUP_LANES * P_W;
  localparam integer POST_DEPTH = 64;
  localparam integer POST_ADDR_W = 6;
  localparam integer SIGN_DEPTH = 256;
  localparam integer SIGN_ADDR_W = 8;
  localparam integer MIN_DEPTH = 256;
  localparam integer MIN_ADDR_W = 8;
  localparam integer MIN_WORD_W = 64;
  localparam integer MIN_WORDS = 10;

  // sequencer outputs used in the group
  wire min_valid;
  wire [EDGE_W-1:0] min_edge;
  wire [COL_W-1:0] min_col;
  wire upd_issue;
  wire [EDGE_W-1:0] upd_issue_edge;
  wire upd_valid;
  wire [COL_W-1:0] upd_col;

  genvar slot_index;
  genvar lane;

  wire parity_zero;
  wire parity_zero_next;
  wire changed_any;
  wire changed_any_next;
  wire [SLOTS*2-1:0] slot_mode;
  wire [SLOTS-1:0] comb_ok;
  wire [SIGN_ADDR_W-1:0] min_sign_addr;
  wire [SIGN_ADDR_W-1:0] upd_sign_addr;
  wire [GROUP_LANES-1:0] sign_rd_data;
  wire [GROUP_LANES-1:0] upd_sign;
  wire upd_sign_valid;
  wire mn_rd_en;
  wire [MIN_ADDR_W-1:0] mn_rd_addr;
  wire mn_wr_en;
  wire [MIN_ADDR_W-1:0] mn_wr_addr;
  wire [3:0] mn_word;
  wire [MIN_WORD_W-1:0] mn_rd_data;
  wire [MIN_WORD_W-1:0] mn_wr_data;
  wire first_iter;
  wire [OFFSET_W-1:0] min_offset;
  wire [GROUP_W-1:0] upd_data;
  wire [SLOTS*GROUP_W-1:0] post_rd_data;

  // minimum-search pipeline registers
  reg [3:0] min_valid_pipe;
  reg [EDGE_W-1:0] edge_b_reg;
  reg [EDGE_W-1:0] edge_c_reg;
  reg [EDGE_W-1:0] edge_d_reg;
  reg [EDGE_W-1:0] edge_e_reg;
  reg [SIGN_ADDR_W-1:0] sign_b_reg;
  reg [SIGN_ADDR_W-1:0] sign_c_reg;
  reg [GROUP_W-1:0] post_reg;

  // update write pipeline registers
  reg [2:0] upd_valid_pipe;
  reg [COL_W-1:0] col_b_reg;
  reg [COL_W-1:0] col_c_reg;
  reg [COL_W-1:0] col_d_reg;
  reg [SIGN_ADDR_W-1:0] upd_sign_addr_reg;
  reg mn_rd_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      min_valid_pipe  <= 4'd0;
      upd_valid_pipe  <= 3'b000;
      mn_rd_valid_reg <= 1'b0;
    end else begin
      min_valid_pipe  <= {min_valid_pipe[2:0], min_valid};
      upd_valid_pipe  <= {upd_valid_pipe[1:0], upd_valid};
      mn_rd_valid_reg <= mn_rd_en;
    end
  end

  always @(posedge clk) begin
    edge_b_reg        <= min_edge;
    edge_c_reg        <= edge_b_reg;
    edge_d_reg        <= edge_c_reg;
    edge_e_reg        <= edge_d_reg;
    sign_b_reg        <= min_sign_addr;
    sign_c_reg        <= sign_b_reg;
    col_b_reg         <= upd_col;
    col_c_reg         <= col_b_reg;
    col_d_reg         <= col_c_reg;
    upd_sign_addr_reg <= upd_sign_addr;
    post_reg          <= win_parity ? post_rd_data[GROUP_W+:GROUP_W] : post_rd_data[0+:GROUP_W];
  end

  hhb_ldpc_seq #(
      .COUNT_W    (COUNT_W),
      .EDGE_W     (EDGE_W),
      .COL_W      (COL_W),
      .SHIFT_W    (SHIFT_W),
      .LAYER_W    (LAYER_W),
      .ITER_W     (ITER_W),
      .OFFSET_W   (OFFSET_W),
      .SIGN_ADDR_W(SIGN_ADDR_W),
      .MIN_ADDR_W (MIN_ADDR_W),
      .MIN_WORDS  (MIN_WORDS)
  ) u_seq (
      .clk             (clk),
      .rst             (rst),
      .win_start       (win_start),
      .win_end         (win_end),
      .win_parity      (win_parity),
      .win_count       (win_count),
      .load_start      (load_start),
      .load_done       (wr_last),
      .done_slot       (wr_slot),
      .load_slot       (load_slot),
      .load_rate       (load_rate),
      .load_zsel       (load_zsel),
      .load_max_iter   (load_max_iter),
      .load_offset     (load_offset),
      .free_start      (free_start),
      .free_slot       (free_slot),
      .parity_zero     (parity_zero),
      .parity_zero_next(parity_zero_next),
      .changed_any     (changed_any),
      .changed_any_next(changed_any_next),
      .ok              (ok),
      .comb_ok         (comb_ok),
      .degree_max      (degree_max),
      .min_valid       (min_valid),
      .min_edge        (min_edge),
      .min_col         (min_col),
      .min_shift       (min_shift),
      .min_mode        (min_mode),
      .upd_issue       (upd_issue),
      .upd_issue_edge  (upd_issue_edge),
      .upd_valid       (upd_valid),
      .upd_col         (upd_col),
      .upd_shift       (upd_shift),
      .upd_mode        (upd_mode),
      .min_sign_addr   (min_sign_addr),
      .upd_sign_addr   (upd_sign_addr),
      .mn_rd_en        (mn_rd_en),
      .mn_rd_addr      (mn_rd_addr),
      .mn_wr_en        (mn_wr_en),
      .mn_wr_addr      (mn_wr_addr),
      .mn_word         (mn_word),
      .first_iter      (first_iter),
      .min_offset      (min_offset),
      .slot_idle       (slot_idle),
      .slot_done       (slot_done),
      .slot_mode       (slot_mode),
      .slot_iter       (slot_iter),
      .slot_pass       (slot_pass)
  );

  generate
    // posterior memories, one per slot, as a slot makes one access per cycle
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_post
      wire load_write = wr_valid && (wr_slot == slot_index);
      wire upd_write = upd_valid_pipe[2] && (win_parity != slot_index);
      wire min_read = min_valid && (win_parity == slot_index);
      wire hd_read = hd_en && (free_slot == slot_index);
      wire [COL_W-1:0] column = load_write ? wr_col : upd_write ? col_d_reg :
        min_read ? min_col : hd_col;
      wire [GROUP_W-1:0] rd_word;

      hhb_ram_1p #(
          .DEPTH (POST_DEPTH),
          .WIDTH (GROUP_W),
          .ADDR_W(POST_ADDR_W)
      ) u_post (
          .clk  (clk),
          .en   (load_write || upd_write || min_read || hd_read),
          .we   (load_write || upd_write),
          .addr ({{(POST_ADDR_W - COL_W) {1'b0}}, column}),
          .wdata(load_write ? wr_data : inv_data),
          .wmask({GROUP_W{1'b1}}),
          .rdata(rd_word)
      );

      assign post_rd_data[slot_index*GROUP_W+:GROUP_W] = rd_word;

      // hard decisions for retirement, registered because the macro's clock-to-output
      // alone exceeds the output budget
      reg [GROUP_LANES-1:0] hd_reg;

      for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin : g_hd
        always @(posedge clk) begin
          hd_reg[lane] <= rd_word[lane*P_W+P_W-1];
        end
      end

      assign hd_data[slot_index*GROUP_LANES+:GROUP_LANES] = hd_reg;

      // stop decision over the groups of the codeword, peers 0, 1 and 2 being the groups
      // whose index differs in bit 0, bit 1 and both
      wire [1:0] mode = slot_mode[slot_index*2+:2];
      wire own_ok = ok[slot_index];
      wire pair_ok = own_ok && peer_ok[0*SLOTS+slot_index];
      wire all_ok = pair_ok && peer_ok[1*SLOTS+slot_index] && peer_ok[2*SLOTS+slot_index];

      assign comb_ok[slot_index] = (mode == 2'd0) ? own_ok : (mode == 2'd1) ? pair_ok : all_ok;
    end
  endgenerate

  assign post_data = post_reg;
  assign upd_out   = upd_data;

  hhb_ldpc_cnu #(
      .LANES     (GROUP_LANES),
      .P_W       (P_W),
      .EDGE_W    (EDGE_W),
      .OFFSET_W  (OFFSET_W),
      .MIN_WORD_W(MIN_WORD_W),
      .MIN_WORDS (MIN_WORDS)
  ) u_cnu (
      .clk             (clk),
      .rst             (rst),
      .win_start       (win_start),
      .win_end         (win_end),
      .rec_load        (rec_load),
      .first_iter      (first_iter),
      .offset          (min_offset),
      .min_valid       (min_valid_pipe[3]),
      .msg_edge        (edge_d_reg),
      .min_edge        (edge_e_reg),
      .min_slot        (win_parity),
      .min_data        (rot_data),
      .sign_rd_data    (sign_rd_data),
      .mn_rd_valid     (mn_rd_valid_reg),
      .mn_rd_data      (mn_rd_data),
      .mn_word         (mn_word),
      .mn_wr_data      (mn_wr_data),
      .parity_zero     (parity_zero),
      .parity_zero_next(parity_zero_next),
      .upd_issue       (upd_issue),
      .upd_edge        (upd_issue_edge),
      .upd_slot        (~win_parity),
      .upd_data        (upd_data),
      .upd_sign        (upd_sign),
      .upd_sign_valid  (upd_sign_valid),
      .changed_any     (changed_any),
      .changed_any_next(changed_any_next)
  );

  // message signs, one word per slot and edge, read in the search and written in the update
  hhb_ram_2p #(
      .DEPTH (SIGN_DEPTH),
      .WIDTH (GROUP_LANES),
      .ADDR_W(SIGN_ADDR_W)
  ) u_signs (
      .clk    (clk),
      .wr_en  (upd_sign_valid),
      .wr_addr(upd_sign_addr_reg),
      .wr_data(upd_sign),
      .wr_mask({GROUP_LANES{1'b1}}),
      .rd_en  (min_valid_pipe[1]),
      .rd_addr(sign_c_reg),
      .rd_data(sign_rd_data)
  );

  // minima, ten words per slot and layer
  hhb_ram_2p #(
      .DEPTH (MIN_DEPTH),
      .WIDTH (MIN_WORD_W),
      .ADDR_W(MIN_ADDR_W)
  ) u_minima (
      .clk    (clk),
      .wr_en  (mn_wr_en),
      .wr_addr(mn_wr_addr),
      .wr_data(mn_wr_data),
      .wr_mask({MIN_WORD_W{1'b1}}),
      .rd_en  (mn_rd_en),
      .rd_addr(mn_rd_addr),
      .rd_data(mn_rd_data)
  );

endmodule
