module hhb_ldpc_seq #(
    parameter integer COUNT_W = 6,
    parameter integer EDGE_W = 5,
    parameter integer COL_W = 5,
    parameter integer SHIFT_W = 7,
    parameter integer LAYER_W = 4,
    parameter integer ITER_W = 6,
    parameter integer OFFSET_W = 4,
    parameter integer SIGN_ADDR_W = 8,
    parameter integer MIN_ADDR_W = 8,
    parameter integer MIN_WORDS = 10
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   win_start,
    input  wire                   win_end,
    input  wire                   win_parity,
    input  wire [    COUNT_W-1:0] win_count,
    input  wire                   load_start,
    input  wire                   load_done,
    input  wire                   done_slot,
    input  wire                   load_slot,
    input  wire [            1:0] load_rate,
    input  wire [            1:0] load_zsel,
    input  wire [     ITER_W-1:0] load_max_iter,
    input  wire [   OFFSET_W-1:0] load_offset,
    input  wire                   free_start,
    input  wire                   free_slot,
    input  wire                   parity_zero,
    input  wire                   parity_zero_next,
    input  wire                   changed_any,
    input  wire                   changed_any_next,
    output wire [            1:0] ok,
    input  wire [            1:0] comb_ok,
    output wire [     EDGE_W-1:0] degree_max,
    output reg                    min_valid,
    output reg  [     EDGE_W-1:0] min_edge,
    output reg  [      COL_W-1:0] min_col,
    output reg  [    SHIFT_W-1:0] min_shift,
    output reg  [            1:0] min_mode,
    output wire                   upd_issue,
    output wire [     EDGE_W-1:0] upd_issue_edge,
    output reg                    upd_valid,
    output reg  [      COL_W-1:0] upd_col,
    output reg  [    SHIFT_W-1:0] upd_shift,
    output reg  [            1:0] upd_mode,
    output reg  [SIGN_ADDR_W-1:0] min_sign_addr,
    output reg  [SIGN_ADDR_W-1:0] upd_sign_addr,
    output wire                   mn_rd_en,
    output wire [ MIN_ADDR_W-1:0] mn_rd_addr,
    output wire                   mn_wr_en,
    output wire [ MIN_ADDR_W-1:0] mn_wr_addr,
    output wire [            3:0] mn_word,
    output reg                    first_iter,
    output wire [   OFFSET_W-1:0] min_offset,
    output wire [            1:0] slot_idle,
    output wire [            1:0] slot_done,
    output wire [            3:0] slot_mode,
    output wire [   2*ITER_W-1:0] slot_iter,
    output wire [            1:0] slot_pass
);

  localparam integer SLOTS = 2;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_DECODE = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;
  localparam integer BASE_W = SIGN_ADDR_W - 1;
  localparam integer REC_W = 5;
  localparam [REC_W-1:0] SLOT_RECORDS = 5'd12;

  // slot contexts, registers inside g_slot
  wire [2:0] state_reg[0:SLOTS-1];
  wire [1:0] rate_reg[0:SLOTS-1];
  wire [1:0] zsel_reg[0:SLOTS-1];
  wire [OFFSET_W-1:0] offset_reg[0:SLOTS-1];
  wire [LAYER_W-1:0] layer_reg[0:SLOTS-1];
  wire [ITER_W-1:0] iter_reg[0:SLOTS-1];
  wire pending_reg[0:SLOTS-1];
  wire [BASE_W-1:0] edge_base_reg[0:SLOTS-1];

  // window roles latched at the window start
  reg act_min_reg;
  reg act_upd_reg;
  reg [EDGE_W-1:0] deg_min_reg;
  reg [EDGE_W-1:0] deg_upd_reg;
  reg [MIN_ADDR_W-1:0] mn_rd_base_reg;
  reg [MIN_ADDR_W-1:0] mn_wr_base_reg;
  reg [EDGE_W-1:0] degree_max_reg;

  wire min_slot = win_parity;
  wire upd_slot = ~win_parity;

  function [LAYER_W-1:0] last_layer;
    input [1:0] rate;
    begin
      case (rate)
        2'd0: last_layer = 4'd11;
        2'd1: last_layer = 4'd7;
        2'd2: last_layer = 4'd5;
        default: last_layer = 4'd3;
      endcase
    end
  endfunction

  function [SHIFT_W-1:0] reduce_shift;
    input [SHIFT_W-1:0] shift;
    input [1:0] zsel;
    begin
      case (zsel)
        2'd0: reduce_shift = {2'b00, shift[4:0]};
        2'd1: reduce_shift = {1'b0, shift[5:0]};
        default: reduce_shift = shift;
      endcase
    end
  endfunction

  // first word of the minima of a slot and layer, ten words per record
  function [MIN_ADDR_W-1:0] record_base;
    input slot;
    input [LAYER_W-1:0] layer;
    reg [MIN_ADDR_W-1:0] record;
    begin
      record = {{(MIN_ADDR_W - LAYER_W) {1'b0}}, layer} +
          (slot ? {{(MIN_ADDR_W - REC_W) {1'b0}}, SLOT_RECORDS} : {MIN_ADDR_W{1'b0}});
      record_base = (record << 3) + (record << 1);
    end
  endfunction

  // roles of this window
  wire act_min_now = ((state_reg[min_slot] == ST_DECODE) && !pending_reg[min_slot]) ||
      (state_reg[min_slot] == ST_CHECK);
  wire act_upd_now = (state_reg[upd_slot] == ST_DECODE) && pending_reg[upd_slot];

  // edge issue
  wire [EDGE_W-1:0] edge_index = win_count[EDGE_W-1:0] - 1'b1;
  wire count_nonzero = (win_count != {COUNT_W{1'b0}});
  wire min_issue = act_min_reg && count_nonzero && (win_count <= {1'b0, deg_min_reg});
  assign upd_issue = act_upd_reg && count_nonzero && (win_count <= {1'b0, deg_upd_reg});
  assign upd_issue_edge = edge_index;

  wire [  COL_W-1:0] min_rom_col;
  wire [SHIFT_W-1:0] min_rom_shift;
  wire [ EDGE_W-1:0] min_rom_degree;
  wire [  COL_W-1:0] upd_rom_col;
  wire [SHIFT_W-1:0] upd_rom_shift;
  wire [ EDGE_W-1:0] upd_rom_degree;

  hhb_ldpc_rom u_min_rom (
      .rate      (rate_reg[min_slot]),
      .layer     (layer_reg[min_slot]),
      .edge_index(edge_index),
      .column    (min_rom_col),
      .shift     (min_rom_shift),
      .degree    (min_rom_degree)
  );

  hhb_ldpc_rom u_upd_rom (
      .rate      (rate_reg[upd_slot]),
      .layer     (layer_reg[upd_slot]),
      .edge_index(edge_index),
      .column    (upd_rom_col),
      .shift     (upd_rom_shift),
      .degree    (upd_rom_degree)
  );

  wire [EDGE_W-1:0] deg_min_now = act_min_now ? min_rom_degree : {EDGE_W{1'b0}};
  wire [EDGE_W-1:0] deg_upd_now = act_upd_now ? upd_rom_degree : {EDGE_W{1'b0}};
  wire [EDGE_W-1:0] deg_max_now = (deg_min_now > deg_upd_now) ? deg_min_now : deg_upd_now;

  // the window controller takes the degree in count 1, so it leaves a register
  always @(posedge clk) begin
    if (rst) begin
      degree_max_reg <= {EDGE_W{1'b0}};
    end else if (win_start) begin
      degree_max_reg <= deg_max_now;
    end
  end

  assign degree_max = degree_max_reg;

  always @(posedge clk) begin
    if (rst) begin
      act_min_reg <= 1'b0;
      act_upd_reg <= 1'b0;
      deg_min_reg <= {EDGE_W{1'b0}};
      deg_upd_reg <= {EDGE_W{1'b0}};
      first_iter  <= 1'b0;
      min_valid   <= 1'b0;
      upd_valid   <= 1'b0;
    end else begin
      if (win_start) begin
        act_min_reg <= act_min_now;
        act_upd_reg <= act_upd_now;
        deg_min_reg <= deg_min_now;
        deg_upd_reg <= deg_upd_now;
        first_iter  <= (iter_reg[min_slot] == {ITER_W{1'b0}});
      end
      min_valid <= min_issue;
      upd_valid <= upd_issue;
    end
  end

  // the slot updating now searches next, so its next layer's minima are fetched
  wire [LAYER_W-1:0] upd_layer = layer_reg[upd_slot];
  wire upd_wrap = (upd_layer == last_layer(rate_reg[upd_slot]));

  // the wrap selects between two bases, which keeps the compare out of the times ten
  wire [MIN_ADDR_W-1:0] upd_first_base = record_base(upd_slot, {LAYER_W{1'b0}});
  wire [MIN_ADDR_W-1:0] upd_next_base = record_base(upd_slot, upd_layer + 1'b1);

  always @(posedge clk) begin
    if (win_start) begin
      mn_rd_base_reg <= upd_wrap ? upd_first_base : upd_next_base;
      mn_wr_base_reg <= record_base(upd_slot, upd_layer);
    end
  end

  // minima moves on counts 1 to 10 of an update window
  wire mn_move = act_upd_reg && count_nonzero && (win_count <= MIN_WORDS[COUNT_W-1:0]);
  wire [MIN_ADDR_W-1:0] mn_offset = {{(MIN_ADDR_W - EDGE_W) {1'b0}}, edge_index};

  assign mn_rd_en   = mn_move;
  assign mn_rd_addr = mn_rd_base_reg + mn_offset;
  assign mn_wr_en   = mn_move;
  assign mn_wr_addr = mn_wr_base_reg + mn_offset;
  assign mn_word    = edge_index[3:0];

  // message signs, one word per slot and edge of the code
  wire [BASE_W-1:0] edge_offset = {{(BASE_W - EDGE_W) {1'b0}}, edge_index};

  // stage 1 addresses
  always @(posedge clk) begin
    min_sign_addr <= {min_slot, edge_base_reg[min_slot] + edge_offset};
    upd_sign_addr <= {upd_slot, edge_base_reg[upd_slot] + edge_offset};
    min_edge <= edge_index;
    min_col <= min_rom_col;
    min_shift <= reduce_shift(min_rom_shift, zsel_reg[min_slot]);
    min_mode <= act_min_reg ? zsel_reg[min_slot] : 2'd0;
    upd_col <= upd_rom_col;
    upd_shift <= reduce_shift(upd_rom_shift, zsel_reg[upd_slot]);
    upd_mode <= act_upd_reg ? zsel_reg[upd_slot] : 2'd0;
  end

  assign min_offset = offset_reg[min_slot];

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      reg [2:0] slot_state_reg;
      reg [1:0] slot_rate_reg;
      reg [1:0] slot_zsel_reg;
      reg [ITER_W-1:0] slot_max_iter_reg;
      reg [OFFSET_W-1:0] slot_offset_reg;
      reg [LAYER_W-1:0] slot_layer_reg;
      reg [BASE_W-1:0] slot_edge_base_reg;
      reg [ITER_W-1:0] slot_iter_reg;
      reg slot_pending_reg;
      reg slot_parity_ok_reg;
      reg slot_changed_reg;
      reg slot_pass_reg;
      reg slot_ok_reg;
      reg slot_idle_reg;
      reg slot_done_reg;

      reg [2:0] state_next;
      reg [LAYER_W-1:0] layer_next;
      reg [BASE_W-1:0] edge_base_next;
      reg [ITER_W-1:0] iter_next;
      reg pending_next;
      reg parity_ok_next;
      reg changed_next;
      reg pass_next;

      wire is_min = (min_slot == slot);
      wire searched = win_end && is_min && act_min_reg;
      wire updated = win_end && !is_min && act_upd_reg;
      wire at_last = (slot_layer_reg == last_layer(slot_rate_reg));
      wire [ITER_W-1:0] iter_inc = slot_iter_reg + 1'b1;

      always @(*) begin
        state_next     = slot_state_reg;
        layer_next     = slot_layer_reg;
        edge_base_next = slot_edge_base_reg;
        iter_next      = slot_iter_reg;
        pending_next   = slot_pending_reg;
        parity_ok_next = slot_parity_ok_reg;
        changed_next   = slot_changed_reg;
        pass_next      = slot_pass_reg;
        if (load_start && (load_slot == slot)) begin
          state_next     = ST_LOAD;
          layer_next     = {LAYER_W{1'b0}};
          edge_base_next = {BASE_W{1'b0}};
          iter_next      = {ITER_W{1'b0}};
          pending_next   = 1'b0;
          parity_ok_next = 1'b1;
          changed_next   = 1'b0;
          pass_next      = 1'b0;
        end else if (load_done && (done_slot == slot)) begin
          state_next = ST_DECODE;
        end else if (free_start && (free_slot == slot)) begin
          state_next = ST_IDLE;
        end else if (searched && (slot_state_reg == ST_DECODE)) begin
          pending_next   = 1'b1;
          parity_ok_next = slot_parity_ok_reg && parity_zero;
        end else if (searched) begin
          // final check pass, reads only
          parity_ok_next = slot_parity_ok_reg && parity_zero;
          if (at_last) begin
            state_next = ST_DONE;
            pass_next  = comb_ok[slot];
          end else begin
            layer_next = slot_layer_reg + 1'b1;
          end
        end else if (updated) begin
          pending_next = 1'b0;
          if (at_last) begin
            iter_next      = iter_inc;
            layer_next     = {LAYER_W{1'b0}};
            edge_base_next = {BASE_W{1'b0}};
            parity_ok_next = 1'b1;
            changed_next   = 1'b0;
            if (comb_ok[slot]) begin
              state_next = ST_DONE;
              pass_next  = 1'b1;
            end else if (iter_inc >= slot_max_iter_reg) begin
              state_next = ST_CHECK;
            end
          end else begin
            layer_next     = slot_layer_reg + 1'b1;
            edge_base_next = slot_edge_base_reg + {{(BASE_W - EDGE_W) {1'b0}}, deg_upd_reg};
            changed_next   = slot_changed_reg || changed_any;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          slot_state_reg     <= ST_IDLE;
          slot_layer_reg     <= {LAYER_W{1'b0}};
          slot_edge_base_reg <= {BASE_W{1'b0}};
          slot_iter_reg      <= {ITER_W{1'b0}};
          slot_pending_reg   <= 1'b0;
          slot_parity_ok_reg <= 1'b1;
          slot_changed_reg   <= 1'b0;
          slot_pass_reg      <= 1'b0;
        end else begin
          slot_state_reg     <= state_next;
          slot_layer_reg     <= layer_next;
          slot_edge_base_reg <= edge_base_next;
          slot_iter_reg      <= iter_next;
          slot_pending_reg   <= pending_next;
          slot_parity_ok_reg <= parity_ok_next;
          slot_changed_reg   <= changed_next;
          slot_pass_reg      <= pass_next;
        end
      end

      // status flags and the stop condition leave flops at the group boundary, so each is
      // taken from the next values of its sources and always equals the condition on the
      // current ones
      always @(posedge clk) begin
        if (rst) begin
          slot_idle_reg <= 1'b1;
          slot_done_reg <= 1'b0;
        end else begin
          slot_idle_reg <= (state_next == ST_IDLE);
          slot_done_reg <= (state_next == ST_DONE);
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          slot_ok_reg <= 1'b1;
        end else if (state_next == ST_CHECK) begin
          slot_ok_reg <= parity_ok_next && parity_zero_next;
        end else begin
          slot_ok_reg <= parity_ok_next && !changed_next && !changed_any_next;
        end
      end

      assign ok[slot] = slot_ok_reg;

      // codeword parameters
      always @(posedge clk) begin
        if (load_start && (load_slot == slot)) begin
          slot_rate_reg     <= load_rate;
          slot_zsel_reg     <= load_zsel;
          slot_max_iter_reg <= load_max_iter;
          slot_offset_reg   <= load_offset;
        end
      end

      assign state_reg[slot] = slot_state_reg;
      assign rate_reg[slot] = slot_rate_reg;
      assign zsel_reg[slot] = slot_zsel_reg;
      assign offset_reg[slot] = slot_offset_reg;
      assign layer_reg[slot] = slot_layer_reg;
      assign iter_reg[slot] = slot_iter_reg;
      assign pending_reg[slot] = slot_pending_reg;
      assign edge_base_reg[slot] = slot_edge_base_reg;

      assign slot_idle[slot] = slot_idle_reg;
      assign slot_done[slot] = slot_done_reg;
      assign slot_mode[slot*2+:2] = slot_zsel_reg;
      assign slot_iter[slot*ITER_W+:ITER_W] = slot_iter_reg;
      assign slot_pass[slot] = slot_pass_reg;
    end
  endgenerate

endmodule
