module hhb_ldpc_cnu #(
    parameter integer LANES = 32,
    parameter integer P_W = 8,
    parameter integer EDGE_W = 5,
    parameter integer OFFSET_W = 4,
    parameter integer MIN_WORD_W = 64,
    parameter integer MIN_WORDS = 10
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  win_start,
    input  wire                  win_end,
    input  wire                  rec_load,
    input  wire                  first_iter,
    input  wire [  OFFSET_W-1:0] offset,
    input  wire                  min_valid,
    input  wire [    EDGE_W-1:0] msg_edge,
    input  wire [    EDGE_W-1:0] min_edge,
    input  wire                  min_slot,
    input  wire [ LANES*P_W-1:0] min_data,
    input  wire [     LANES-1:0] sign_rd_data,
    input  wire                  mn_rd_valid,
    input  wire [MIN_WORD_W-1:0] mn_rd_data,
    input  wire [           3:0] mn_word,
    output wire [MIN_WORD_W-1:0] mn_wr_data,
    output wire                  parity_zero,
    output wire                  parity_zero_next,
    input  wire                  upd_issue,
    input  wire [    EDGE_W-1:0] upd_edge,
    input  wire                  upd_slot,
    output wire [ LANES*P_W-1:0] upd_data,
    output wire [     LANES-1:0] upd_sign,
    output wire                  upd_sign_valid,
    output wire                  changed_any,
    output wire                  changed_any_next
);

  localparam integer MAG_W = P_W - 1;
  localparam integer SUM_W = P_W + 1;
  localparam integer Q_W = P_W + 1;
  localparam integer QBUF_ADDR_W = EDGE_W + 1;
  localparam integer QBUF_DEPTH = 1 << QBUF_ADDR_W;
  localparam [MAG_W-1:0] MAG_MAX = {MAG_W{1'b1}};
  localparam [MAG_W-1:0] MSG_MAX = 31;
  localparam signed [SUM_W-1:0] SAT_HIGH = (1 <<< (P_W - 1)) - 1;
  localparam signed [SUM_W-1:0] SAT_LOW = -((1 <<< (P_W - 1)) - 1);

  // record fields of one lane, all but S are stored
  localparam integer REC_M1 = 0;
  localparam integer REC_M2 = MAG_W;
  localparam integer REC_IDX = 2 * MAG_W;
  localparam integer REC_S = 2 * MAG_W + EDGE_W;
  localparam integer REC_W = REC_S + 1;
  localparam integer MIN_W = REC_S;
  localparam integer STORE_W = MIN_WORDS * MIN_WORD_W;
  localparam integer PAD_W = STORE_W - LANES * MIN_W;

  reg [STORE_W-1:0] next_rec_reg;
  reg [LANES*MIN_W-1:0] old_rec_reg;
  reg [LANES*REC_W-1:0] upd_rec_reg;
  wire [LANES*REC_W-1:0] new_rec;
  wire [STORE_W-1:0] store_rec;
  reg [LANES-1:0] upd_sign_reg;
  reg upd_sign_valid_reg;

  // stage 4 results
  reg d_valid_reg;
  reg [EDGE_W-1:0] d_edge_reg;
  reg d_slot_reg;
  reg [LANES*P_W-1:0] d_q_reg;
  reg [LANES-1:0] d_h_reg;

  wire [LANES-1:0] parity_lanes;
  wire [LANES-1:0] parity_lanes_next;

  // update path
  reg u_valid_reg;
  reg [LANES*P_W-1:0] out_data_reg;
  reg out_changed_reg;
  reg changed_reg;

  wire [LANES*Q_W-1:0] qbuf_wr_data;
  wire [LANES*Q_W-1:0] qbuf_rd_data;
  wire [LANES*P_W-1:0] d_q_next;
  wire [LANES-1:0] d_h_next;
  wire [LANES*P_W-1:0] upd_next;
  wire [LANES-1:0] changed_lanes;
  wire [LANES-1:0] new_signs;

  // minima of the next search arrive one word per cycle
  always @(posedge clk) begin
    if (mn_rd_valid) begin
      next_rec_reg <= {mn_rd_data, next_rec_reg[STORE_W-1:MIN_WORD_W]};
    end
    if (rec_load) begin
      old_rec_reg <= first_iter ? {(LANES * MIN_W) {1'b0}} : next_rec_reg[LANES*MIN_W-1:0];
    end
    if (win_end) begin
      upd_rec_reg <= new_rec;
    end
  end

  // record words for the minima store
  wire [MIN_WORD_W-1:0] store_words[0:15];

  assign store_rec[STORE_W-1:LANES*MIN_W] = {PAD_W{1'b0}};
  assign mn_wr_data = store_words[mn_word];

  genvar word;
  generate
    for (word = 0; word < 16; word = word + 1) begin : g_word
      if (word < MIN_WORDS) begin : g_used
        assign store_words[word] = store_rec[word*MIN_WORD_W+:MIN_WORD_W];
      end else begin : g_spare
        assign store_words[word] = {MIN_WORD_W{1'b0}};
      end
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // stage 5 accumulators
      reg [MAG_W-1:0] min1_reg;
      reg [MAG_W-1:0] min2_reg;
      reg [EDGE_W-1:0] idx_reg;
      reg sign_reg;
      reg parity_reg;

      wire [MIN_W-1:0] old_lane = old_rec_reg[lane*MIN_W+:MIN_W];
      wire [REC_W-1:0] upd_lane = upd_rec_reg[lane*REC_W+:REC_W];

      assign store_rec[lane*MIN_W+:MIN_W] = upd_lane[MIN_W-1:0];

      // old message, one stage ahead of q
      reg [MAG_W-1:0] old_mag_reg;
      reg old_neg_reg;

      always @(posedge clk) begin
        old_mag_reg <= (msg_edge == old_lane[REC_IDX+:EDGE_W]) ? old_lane[REC_M2+:MAG_W] :
            old_lane[REC_M1+:MAG_W];
        old_neg_reg <= !first_iter && sign_rd_data[lane];
      end

      wire [MAG_W-1:0] old_mag = old_mag_reg;
      wire old_neg = old_neg_reg;
      wire signed [SUM_W-1:0] p_value = {min_data[lane*P_W+P_W-1], min_data[lane*P_W+:P_W]};
      wire signed [SUM_W-1:0] old_msg = old_neg ? -$signed(
          {2'b00, old_mag}
      ) : $signed(
          {2'b00, old_mag}
      );
      wire signed [SUM_W-1:0] q_full = p_value - old_msg;
      wire [P_W-1:0] q_sat = (q_full > SAT_HIGH) ? SAT_HIGH[P_W-1:0] :
          (q_full < SAT_LOW) ? SAT_LOW[P_W-1:0] : q_full[P_W-1:0];

      assign d_q_next[lane*P_W+:P_W] = q_sat;
      assign d_h_next[lane] = min_data[lane*P_W+P_W-1];

      // minimum search
      wire [P_W-1:0] q_lane = d_q_reg[lane*P_W+:P_W];
      wire q_neg = q_lane[P_W-1];
      wire [MAG_W-1:0] mag = q_neg ? (~q_lane[MAG_W-1:0] + 1'b1) : q_lane[MAG_W-1:0];
      wire first = (d_edge_reg == {EDGE_W{1'b0}});

      assign parity_lanes_next[lane] = !d_valid_reg ? parity_reg :
          first ? d_h_reg[lane] : (parity_reg ^ d_h_reg[lane]);

      always @(posedge clk) begin
        parity_reg <= parity_lanes_next[lane];
      end

      always @(posedge clk) begin
        if (d_valid_reg) begin
          if (first) begin
            min1_reg <= mag;
            min2_reg <= MAG_MAX;
            idx_reg  <= {EDGE_W{1'b0}};
            sign_reg <= q_neg;
          end else begin
            if (mag < min1_reg) begin
              min1_reg <= mag;
              min2_reg <= min1_reg;
              idx_reg  <= d_edge_reg;
            end else if (mag < min2_reg) begin
              min2_reg <= mag;
            end
            sign_reg <= sign_reg ^ q_neg;
          end
        end
      end

      assign parity_lanes[lane] = parity_reg;

      // record with the offset applied
      wire [MAG_W-1:0] off = {{(MAG_W - OFFSET_W) {1'b0}}, offset};
      wire [MAG_W-1:0] m1_off = (min1_reg > off) ? (min1_reg - off) : {MAG_W{1'b0}};
      wire [MAG_W-1:0] m2_off = (min2_reg > off) ? (min2_reg - off) : {MAG_W{1'b0}};

      // messages limited to MSG_MAX, so a posterior clipped at its maximum less the old
      // message still keeps most of its magnitude
      wire [MAG_W-1:0] m1_msg = (m1_off > MSG_MAX) ? MSG_MAX : m1_off;
      wire [MAG_W-1:0] m2_msg = (m2_off > MSG_MAX) ? MSG_MAX : m2_off;

      assign new_rec[lane*REC_W+:REC_W]  = {sign_reg, idx_reg, m2_msg, m1_msg};

      assign qbuf_wr_data[lane*Q_W+:Q_W] = {d_h_reg[lane], d_q_reg[lane*P_W+:P_W]};

      // update: new posterior from q and the new message
      wire [  Q_W-1:0] qbuf_lane = qbuf_rd_data[lane*Q_W+:Q_W];
      reg  [MAG_W-1:0] new_mag_reg;

      // new magnitude, built while the q buffer is read
      always @(posedge clk) begin
        new_mag_reg <= (upd_edge == upd_lane[REC_IDX+:EDGE_W]) ? upd_lane[REC_M2+:MAG_W] :
            upd_lane[REC_M1+:MAG_W];
      end

      wire [MAG_W-1:0] new_mag = new_mag_reg;
      wire new_neg = upd_lane[REC_S] ^ qbuf_lane[P_W-1];
      wire signed [SUM_W-1:0] q_value = {qbuf_lane[P_W-1], qbuf_lane[P_W-1:0]};
      wire signed [SUM_W-1:0] new_msg = new_neg ? -$signed(
          {2'b00, new_mag}
      ) : $signed(
          {2'b00, new_mag}
      );
      wire signed [SUM_W-1:0] p_full = q_value + new_msg;
      wire [P_W-1:0] p_sat = (p_full > SAT_HIGH) ? SAT_HIGH[P_W-1:0] :
          (p_full < SAT_LOW) ? SAT_LOW[P_W-1:0] : p_full[P_W-1:0];

      assign upd_next[lane*P_W+:P_W] = p_sat;
      assign changed_lanes[lane] = p_sat[P_W-1] ^ qbuf_lane[P_W];
      assign new_signs[lane] = new_neg;
    end
  endgenerate

  always @(posedge clk) begin
    d_edge_reg <= min_edge;
    d_slot_reg <= min_slot;
    d_q_reg <= d_q_next;
    d_h_reg <= d_h_next;
    out_data_reg <= upd_next;
    upd_sign_reg <= new_signs;
  end

  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
      u_valid_reg <= 1'b0;
      upd_sign_valid_reg <= 1'b0;
      out_changed_reg <= 1'b0;
      changed_reg <= 1'b0;
    end else begin
      d_valid_reg <= min_valid;
      u_valid_reg <= upd_issue;
      upd_sign_valid_reg <= u_valid_reg;
      out_changed_reg <= u_valid_reg && (|changed_lanes);
      if (win_start) begin
        changed_reg <= 1'b0;
      end else if (out_changed_reg) begin
        changed_reg <= 1'b1;
      end
    end
  end

  assign parity_zero = ~|parity_lanes;
  assign parity_zero_next = ~|parity_lanes_next;
  assign changed_any_next = !win_start && (changed_reg || out_changed_reg);
  assign upd_data = out_data_reg;
  assign changed_any = changed_reg;
  assign upd_sign = upd_sign_reg;
  assign upd_sign_valid = upd_sign_valid_reg;

  // q buffer, one half per slot
  hhb_ram_2p #(
      .DEPTH    (QBUF_DEPTH),
      .WIDTH    (LANES * Q_W),
      .ADDR_W   (QBUF_ADDR_W),
      .FULL_WORD(1)
  ) u_qbuf (
      .clk    (clk),
      .wr_en  (d_valid_reg),
      .wr_addr({d_slot_reg, d_edge_reg}),
      .wr_data(qbuf_wr_data),
      .wr_mask({(LANES * Q_W) {1'b1}}),
      .rd_en  (upd_issue),
      .rd_addr({upd_slot, upd_edge}),
      .rd_data(qbuf_rd_data)
  );

endmodule
