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
  localparam integer REC_W = 44;
  localparam integer CN_W = GROUP_LANES * REC_W;
  localparam integer CN_ADDR_W = LAYER_W + 1;

  // window controller
  wire [COUNT_W-1:0] win_count;
  wire win_parity;
  wire win_start;
  wire win_end;
  wire rec_load;
  wire [GROUPS*EDGE_W-1:0] degree_max;

  hhb_ldpc_win #(
      .GROUPS (GROUPS),
      .EDGE_W (EDGE_W),
      .COUNT_W(COUNT_W)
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

  // rotator controls, one cycle after the addresses
  reg [GROUPS*SHIFT_W-1:0] rot_shift_reg;
  reg [GROUPS*2-1:0] rot_mode_reg;
  reg [GROUPS*SHIFT_W-1:0] inv_shift_reg;
  reg [GROUPS*2-1:0] inv_mode_reg;

  always @(posedge clk) begin
    rot_shift_reg <= seq_min_shift;
    rot_mode_reg  <= seq_min_mode;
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
      wire [CN_ADDR_W-1:0] cn_rd_addr;
      wire cn_wr_en;
      wire [CN_ADDR_W-1:0] cn_wr_addr;
      wire [CN_W-1:0] cn_rd_data;
      wire [CN_W-1:0] new_rec;
      wire first_iter;
      wire [OFFSET_W-1:0] min_offset;
      wire [GROUP_W-1:0] upd_data;
      wire [SLOTS*GROUP_W-1:0] post_rd_data;

      // minimum-search pipeline registers
      reg [2:0] min_valid_pipe;
      reg [EDGE_W-1:0] edge_b_reg;
      reg [EDGE_W-1:0] edge_c_reg;
      reg [EDGE_W-1:0] edge_d_reg;

      // update write pipeline registers
      reg [2:0] upd_valid_pipe;
      reg [COL_W-1:0] col_b_reg;
      reg [COL_W-1:0] col_c_reg;
      reg [COL_W-1:0] col_d_reg;

      always @(posedge clk) begin
        if (rst) begin
          min_valid_pipe <= 3'b000;
          upd_valid_pipe <= 3'b000;
        end else begin
          min_valid_pipe <= {min_valid_pipe[1:0], seq_min_valid[group]};
          upd_valid_pipe <= {upd_valid_pipe[1:0], seq_upd_valid[group]};
        end
      end

      always @(posedge clk) begin
        edge_b_reg <= seq_min_edge[group*EDGE_W+:EDGE_W];
        edge_c_reg <= edge_b_reg;
        edge_d_reg <= edge_c_reg;
        col_b_reg  <= seq_upd_col[group*COL_W+:COL_W];
        col_c_reg  <= col_b_reg;
        col_d_reg  <= col_c_reg;
      end

      hhb_ldpc_seq #(
          .COUNT_W (COUNT_W),
          .EDGE_W  (EDGE_W),
          .COL_W   (COL_W),
          .SHIFT_W (SHIFT_W),
          .LAYER_W (LAYER_W),
          .ITER_W  (ITER_W),
          .OFFSET_W(OFFSET_W)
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
          .cn_rd_addr    (cn_rd_addr),
          .cn_wr_en      (cn_wr_en),
          .cn_wr_addr    (cn_wr_addr),
          .first_iter    (first_iter),
          .min_offset    (min_offset),
          .slot_idle     (slot_idle[group*SLOTS+:SLOTS]),
          .slot_done     (slot_done[group*SLOTS+:SLOTS]),
          .slot_mode     (seq_slot_mode[group*SLOTS*2+:SLOTS*2]),
          .slot_iter     (slot_iter[group*SLOTS*ITER_W+:SLOTS*ITER_W]),
          .slot_pass     (slot_pass[group*SLOTS+:SLOTS])
      );

      // posterior memories
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_post
        wire load_write = wr_valid && wr_mask[group] && (wr_slot == slot);
        wire upd_write = upd_valid_pipe[2] && (win_parity != slot);

        hhb_ldpc_post #(
            .COL_W(COL_W),
            .LANES(GROUP_LANES),
            .WIDTH(P_W)
        ) u_post (
            .clk(clk),
            .wr_en(load_write || upd_write),
            .wr_col(load_write ? wr_col : col_d_reg),
            .wr_data(load_write ? wr_data[group*GROUP_W+:GROUP_W] : inv_out[group*GROUP_W+:GROUP_W]),
            .rd_en(seq_min_valid[group]),
            .rd_col(seq_min_col[group*COL_W+:COL_W]),
            .rd_data(post_rd_data[slot*GROUP_W+:GROUP_W]),
            .hd_col(hd_col),
            .hd_data(hd_data[(group*SLOTS+slot)*GROUP_LANES+:GROUP_LANES])
        );
      end

      assign rot_in[group*GROUP_W+:GROUP_W] = win_parity ? post_rd_data[GROUP_W+:GROUP_W] :
          post_rd_data[0+:GROUP_W];
      assign inv_in[group*GROUP_W+:GROUP_W] = upd_data;

      hhb_ldpc_cnu #(
          .LANES   (GROUP_LANES),
          .P_W     (P_W),
          .EDGE_W  (EDGE_W),
          .REC_W   (REC_W),
          .OFFSET_W(OFFSET_W)
      ) u_cnu (
          .clk        (clk),
          .rst        (rst),
          .win_start  (win_start),
          .win_end    (win_end),
          .rec_load   (rec_load),
          .first_iter (first_iter),
          .offset     (min_offset),
          .min_valid  (min_valid_pipe[2]),
          .msg_edge   (edge_c_reg),
          .min_edge   (edge_d_reg),
          .min_slot   (win_parity),
          .min_data   (rot_out[group*GROUP_W+:GROUP_W]),
          .old_rec    (cn_rd_data),
          .new_rec    (new_rec),
          .parity_zero(parity_zero),
          .upd_issue  (seq_upd_issue[group]),
          .upd_edge   (seq_upd_issue_edge[group*EDGE_W+:EDGE_W]),
          .upd_slot   (~win_parity),
          .upd_data   (upd_data),
          .changed_any(changed_any)
      );

      // check messages, one word per slot and layer
      hhb_ldpc_ram #(
          .WIDTH (CN_W),
          .ADDR_W(CN_ADDR_W)
      ) u_cnmem (
          .clk    (clk),
          .wr_en  (cn_wr_en),
          .wr_addr(cn_wr_addr),
          .wr_data(new_rec),
          .rd_en  (win_start),
          .rd_addr(cn_rd_addr),
          .rd_data(cn_rd_data)
      );

    end
  endgenerate

endmodule
