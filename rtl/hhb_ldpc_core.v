module hhb_ldpc_core #(
    parameter integer GROUPS = 4,
    parameter integer SLOTS = 2,
    parameter integer GROUP_LANES = 32,
    parameter integer P_W = 8,
    parameter integer COL_W = 5,
    parameter integer ITER_W = 6,
    parameter integer OFFSET_W = 4
) (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                load_start,
    input  wire [                  GROUPS-1:0] load_mask,
    input  wire                                load_slot,
    input  wire [                         1:0] load_rate,
    input  wire [                         1:0] load_zsel,
    input  wire [                  ITER_W-1:0] load_max_iter,
    input  wire [                OFFSET_W-1:0] load_offset,
    input  wire                                wr_valid,
    input  wire [                  GROUPS-1:0] wr_mask,
    input  wire                                wr_slot,
    input  wire [                   COL_W-1:0] wr_col,
    input  wire [  GROUPS*GROUP_LANES*P_W-1:0] wr_data,
    input  wire                                wr_last,
    input  wire                                free_start,
    input  wire [                  GROUPS-1:0] free_mask,
    input  wire                                free_slot,
    input  wire                                hd_en,
    input  wire [                   COL_W-1:0] hd_col,
    output wire [GROUPS*SLOTS*GROUP_LANES-1:0] hd_data,
    output wire [            GROUPS*SLOTS-1:0] slot_idle,
    output wire [            GROUPS*SLOTS-1:0] slot_done,
    output wire [     GROUPS*SLOTS*ITER_W-1:0] slot_iter,
    output wire [            GROUPS*SLOTS-1:0] slot_pass
);

  localparam integer LANES = GROUPS * GROUP_LANES;
  localparam integer GROUP_W = GROUP_LANES * P_W;
  localparam integer EDGE_W = 5;
  localparam integer SHIFT_W = 7;
  localparam integer LAYER_W = 4;
  localparam integer COUNT_W = 6;
  localparam integer WIN_EXTRA = 8;
  localparam integer POST_DEPTH = 64;
  localparam integer POST_ADDR_W = 6;
  localparam integer SIGN_DEPTH = 256;
  localparam integer SIGN_ADDR_W = 8;
  localparam integer MIN_DEPTH = 256;
  localparam integer MIN_ADDR_W = 8;
  localparam integer MIN_WORD_W = 64;
  localparam integer MIN_WORDS = 10;

  // window controller
  wire [COUNT_W-1:0] win_count;
  wire win_parity;
  wire win_start;
  wire win_end;
  wire rec_load;
  wire [GROUPS*EDGE_W-1:0] degree_max;

  hhb_ldpc_win #(
      .GROUPS   (GROUPS),
      .EDGE_W   (EDGE_W),
      .COUNT_W  (COUNT_W),
      .WIN_EXTRA(WIN_EXTRA)
  ) u_win (
      .clk       (clk),
      .rst       (rst),
      .degree_max(degree_max),
      .count     (win_count),
      .parity    (win_parity),
      .win_start (win_start),
      .win_end   (win_end),
      .rec_load  (rec_load)
  );

  // group signals
  wire [GROUPS-1:0] seq_min_valid;
  wire [GROUPS*EDGE_W-1:0] seq_min_edge;
  wire [GROUPS*COL_W-1:0] seq_min_col;
  wire [GROUPS*SHIFT_W-1:0] seq_min_shift;
  wire [GROUPS*2-1:0] seq_min_mode;
  wire [GROUPS-1:0] seq_upd_issue;
  wire [GROUPS*EDGE_W-1:0] seq_upd_issue_edge;
  wire [GROUPS-1:0] seq_upd_valid;
  wire [GROUPS*COL_W-1:0] seq_upd_col;
  wire [GROUPS*SHIFT_W-1:0] seq_upd_shift;
  wire [GROUPS*2-1:0] seq_upd_mode;
  wire [GROUPS*SLOTS-1:0] seq_ok;
  wire [GROUPS*SLOTS-1:0] comb_ok;
  wire [GROUPS*SLOTS*2-1:0] seq_slot_mode;
  wire [LANES*P_W-1:0] rot_in;
  wire [LANES*P_W-1:0] rot_out;
  wire [LANES*P_W-1:0] inv_in;
  wire [LANES*P_W-1:0] inv_out;

  // rotator controls, two cycles after the read address for the read and output registers
  reg [GROUPS*SHIFT_W-1:0] min_shift_reg;
  reg [GROUPS*2-1:0] min_mode_reg;
  reg [GROUPS*SHIFT_W-1:0] rot_shift_reg;
  reg [GROUPS*2-1:0] rot_mode_reg;
  reg [GROUPS*SHIFT_W-1:0] inv_shift_reg;
  reg [GROUPS*2-1:0] inv_mode_reg;

  always @(posedge clk) begin
    min_shift_reg <= seq_min_shift;
    min_mode_reg  <= seq_min_mode;
    rot_shift_reg <= min_shift_reg;
    rot_mode_reg  <= min_mode_reg;
    inv_shift_reg <= seq_upd_shift;
    inv_mode_reg  <= seq_upd_mode;
  end

  hhb_ldpc_rot #(
      .INVERSE(0),
      .WIDTH  (P_W),
      .GROUPS (GROUPS)
  ) u_rot (
      .clk    (clk),
      .s_data (rot_in),
      .s_shift(rot_shift_reg),
      .s_mode (rot_mode_reg),
      .m_data (rot_out)
  );

  hhb_ldpc_rot #(
      .INVERSE(1),
      .WIDTH  (P_W),
      .GROUPS (GROUPS)
  ) u_inv (
      .clk    (clk),
      .s_data (inv_in),
      .s_shift(inv_shift_reg),
      .s_mode (inv_mode_reg),
      .m_data (inv_out)
  );

  // stop decisions over the groups of each codeword
  genvar group;
  genvar slot;
  genvar lane;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_comb
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        localparam integer PAIR = (group / 2) * 2;
        wire [1:0] mode = seq_slot_mode[(group*SLOTS+slot)*2+:2];
        wire ok_pair = seq_ok[PAIR*SLOTS+slot] && seq_ok[(PAIR+1)*SLOTS+slot];
        wire ok_all = seq_ok[0*SLOTS+slot] && seq_ok[1*SLOTS+slot] && seq_ok[2*SLOTS+slot] &&
            seq_ok[3*SLOTS+slot];
        assign comb_ok[group*SLOTS+slot] = (mode == 2'd0) ? seq_ok[group*SLOTS+slot] :
            (mode == 2'd1) ? ok_pair : ok_all;
      end
    end
  endgenerate

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire parity_zero;
      wire changed_any;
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
          min_valid_pipe  <= {min_valid_pipe[2:0], seq_min_valid[group]};
          upd_valid_pipe  <= {upd_valid_pipe[1:0], seq_upd_valid[group]};
          mn_rd_valid_reg <= mn_rd_en;
        end
      end

      always @(posedge clk) begin
        edge_b_reg        <= seq_min_edge[group*EDGE_W+:EDGE_W];
        edge_c_reg        <= edge_b_reg;
        edge_d_reg        <= edge_c_reg;
        edge_e_reg        <= edge_d_reg;
        sign_b_reg        <= min_sign_addr;
        sign_c_reg        <= sign_b_reg;
        col_b_reg         <= seq_upd_col[group*COL_W+:COL_W];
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
          .clk           (clk),
          .rst           (rst),
          .win_start     (win_start),
          .win_end       (win_end),
          .win_parity    (win_parity),
          .win_count     (win_count),
          .load_start    (load_start && load_mask[group]),
          .load_done     (wr_last && wr_mask[group]),
          .done_slot     (wr_slot),
          .load_slot     (load_slot),
          .load_rate     (load_rate),
          .load_zsel     (load_zsel),
          .load_max_iter (load_max_iter),
          .load_offset   (load_offset),
          .free_start    (free_start && free_mask[group]),
          .free_slot     (free_slot),
          .parity_zero   (parity_zero),
          .changed_any   (changed_any),
          .ok            (seq_ok[group*SLOTS+:SLOTS]),
          .comb_ok       (comb_ok[group*SLOTS+:SLOTS]),
          .degree_max    (degree_max[group*EDGE_W+:EDGE_W]),
          .min_valid     (seq_min_valid[group]),
          .min_edge      (seq_min_edge[group*EDGE_W+:EDGE_W]),
          .min_col       (seq_min_col[group*COL_W+:COL_W]),
          .min_shift     (seq_min_shift[group*SHIFT_W+:SHIFT_W]),
          .min_mode      (seq_min_mode[group*2+:2]),
          .upd_issue     (seq_upd_issue[group]),
          .upd_issue_edge(seq_upd_issue_edge[group*EDGE_W+:EDGE_W]),
          .upd_valid     (seq_upd_valid[group]),
          .upd_col       (seq_upd_col[group*COL_W+:COL_W]),
          .upd_shift     (seq_upd_shift[group*SHIFT_W+:SHIFT_W]),
          .upd_mode      (seq_upd_mode[group*2+:2]),
          .min_sign_addr (min_sign_addr),
          .upd_sign_addr (upd_sign_addr),
          .mn_rd_en      (mn_rd_en),
          .mn_rd_addr    (mn_rd_addr),
          .mn_wr_en      (mn_wr_en),
          .mn_wr_addr    (mn_wr_addr),
          .mn_word       (mn_word),
          .first_iter    (first_iter),
          .min_offset    (min_offset),
          .slot_idle     (slot_idle[group*SLOTS+:SLOTS]),
          .slot_done     (slot_done[group*SLOTS+:SLOTS]),
          .slot_mode     (seq_slot_mode[group*SLOTS*2+:SLOTS*2]),
          .slot_iter     (slot_iter[group*SLOTS*ITER_W+:SLOTS*ITER_W]),
          .slot_pass     (slot_pass[group*SLOTS+:SLOTS])
      );

      // posterior memories, one per slot, as a slot makes one access per cycle
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_post
        wire load_write = wr_valid && wr_mask[group] && (wr_slot == slot);
        wire upd_write = upd_valid_pipe[2] && (win_parity != slot);
        wire min_read = seq_min_valid[group] && (win_parity == slot);
        wire hd_read = hd_en && free_mask[group] && (free_slot == slot);
        wire [COL_W-1:0] column = load_write ? wr_col : upd_write ? col_d_reg :
            min_read ? seq_min_col[group*COL_W+:COL_W] : hd_col;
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
            .wdata(load_write ? wr_data[group*GROUP_W+:GROUP_W] : inv_out[group*GROUP_W+:GROUP_W]),
            .wmask({GROUP_W{1'b1}}),
            .rdata(rd_word)
        );

        assign post_rd_data[slot*GROUP_W+:GROUP_W] = rd_word;

        // hard decisions for retirement
        for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin : g_hd
          assign hd_data[(group*SLOTS+slot)*GROUP_LANES+lane] = rd_word[lane*P_W+P_W-1];
        end
      end

      assign rot_in[group*GROUP_W+:GROUP_W] = post_reg;
      assign inv_in[group*GROUP_W+:GROUP_W] = upd_data;

      hhb_ldpc_cnu #(
          .LANES     (GROUP_LANES),
          .P_W       (P_W),
          .EDGE_W    (EDGE_W),
          .OFFSET_W  (OFFSET_W),
          .MIN_WORD_W(MIN_WORD_W),
          .MIN_WORDS (MIN_WORDS)
      ) u_cnu (
          .clk           (clk),
          .rst           (rst),
          .win_start     (win_start),
          .win_end       (win_end),
          .rec_load      (rec_load),
          .first_iter    (first_iter),
          .offset        (min_offset),
          .min_valid     (min_valid_pipe[3]),
          .msg_edge      (edge_d_reg),
          .min_edge      (edge_e_reg),
          .min_slot      (win_parity),
          .min_data      (rot_out[group*GROUP_W+:GROUP_W]),
          .sign_rd_data  (sign_rd_data),
          .mn_rd_valid   (mn_rd_valid_reg),
          .mn_rd_data    (mn_rd_data),
          .mn_word       (mn_word),
          .mn_wr_data    (mn_wr_data),
          .parity_zero   (parity_zero),
          .upd_issue     (seq_upd_issue[group]),
          .upd_edge      (seq_upd_issue_edge[group*EDGE_W+:EDGE_W]),
          .upd_slot      (~win_parity),
          .upd_data      (upd_data),
          .upd_sign      (upd_sign),
          .upd_sign_valid(upd_sign_valid),
          .changed_any   (changed_any)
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

    end
  endgenerate

endmodule
