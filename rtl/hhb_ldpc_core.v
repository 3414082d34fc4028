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
  wire [GROUPS*SHIFT_W-1:0] seq_min_shift;
  wire [GROUPS*2-1:0] seq_min_mode;
  wire [GROUPS*SHIFT_W-1:0] seq_upd_shift;
  wire [GROUPS*2-1:0] seq_upd_mode;
  wire [GROUPS*SLOTS-1:0] seq_ok;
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

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      // the groups combine their stop decisions themselves, so the flags pass here as wires
      wire [3*SLOTS-1:0] peer_ok = {
        seq_ok[(group^3)*SLOTS+:SLOTS],
        seq_ok[(group^2)*SLOTS+:SLOTS],
        seq_ok[(group^1)*SLOTS+:SLOTS]
      };

      hhb_ldpc_group #(
          .SLOTS      (SLOTS),
          .GROUP_LANES(GROUP_LANES),
          .P_W        (P_W),
          .COL_W      (COL_W),
          .ITER_W     (ITER_W),
          .OFFSET_W   (OFFSET_W),
          .EDGE_W     (EDGE_W),
          .SHIFT_W    (SHIFT_W),
          .LAYER_W    (LAYER_W),
          .COUNT_W    (COUNT_W)
      ) u_group (
          .clk          (clk),
          .rst          (rst),
          .win_start    (win_start),
          .win_end      (win_end),
          .win_parity   (win_parity),
          .win_count    (win_count),
          .rec_load     (rec_load),
          .load_start   (load_start && load_mask[group]),
          .load_slot    (load_slot),
          .load_rate    (load_rate),
          .load_zsel    (load_zsel),
          .load_max_iter(load_max_iter),
          .load_offset  (load_offset),
          .wr_valid     (wr_valid && wr_mask[group]),
          .wr_slot      (wr_slot),
          .wr_col       (wr_col),
          .wr_data      (wr_data[group*GROUP_W+:GROUP_W]),
          .wr_last      (wr_last && wr_mask[group]),
          .free_start   (free_start && free_mask[group]),
          .free_slot    (free_slot),
          .hd_en        (hd_en && free_mask[group]),
          .hd_col       (hd_col),
          .rot_data     (rot_out[group*GROUP_W+:GROUP_W]),
          .inv_data     (inv_out[group*GROUP_W+:GROUP_W]),
          .peer_ok      (peer_ok),
          .ok           (seq_ok[group*SLOTS+:SLOTS]),
          .degree_max   (degree_max[group*EDGE_W+:EDGE_W]),
          .min_shift    (seq_min_shift[group*SHIFT_W+:SHIFT_W]),
          .min_mode     (seq_min_mode[group*2+:2]),
          .upd_shift    (seq_upd_shift[group*SHIFT_W+:SHIFT_W]),
          .upd_mode     (seq_upd_mode[group*2+:2]),
          .post_data    (rot_in[group*GROUP_W+:GROUP_W]),
          .upd_out      (inv_in[group*GROUP_W+:GROUP_W]),
          .hd_data      (hd_data[group*SLOTS*GROUP_LANES+:SLOTS*GROUP_LANES]),
          .slot_idle    (slot_idle[group*SLOTS+:SLOTS]),
          .slot_done    (slot_done[group*SLOTS+:SLOTS]),
          .slot_iter    (slot_iter[group*SLOTS*ITER_W+:SLOTS*ITER_W]),
          .slot_pass    (slot_pass[group*SLOTS+:SLOTS])
      );
    end
  endgenerate

endmodule
