`include "hhb_defs.vh"

module hhb_trk_ctrl (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   port_open,
    input  wire                   s_sym_tvalid,
    output wire                   s_sym_tready,
    input  wire [  `HHB_IQ_W-1:0] s_sym_tdata,
    input  wire [`HHB_KIND_W-1:0] s_sym_tkind,
    input  wire                   job_valid,
    input  wire                   eob_pending,
    input  wire                   credit_ok,
    input  wire                   credit_ok_next,
    input  wire                   setup_done,
    input  wire [            1:0] mod,
    input  wire [            1:0] zsel,
    input  wire [            7:0] ncw,
    input  wire [           11:0] pilot_np,
    input  wire [            3:0] pilot_lp,
    input  wire                   empty,
    output wire                   job_pop,
    output wire                   burst_start,
    output wire                   trunc,
    output wire                   admit_next,
    output wire                   p_valid,
    output wire [`HHB_KIND_W-1:0] p_kind,
    output wire                   p_pilot,
    output wire                   p_fill,
    output wire [  `HHB_IQ_W-1:0] p_data,
    output wire                   active
);

  localparam integer IQ_W = `HHB_IQ_W;
  localparam integer KIND_W = `HHB_KIND_W;
  localparam integer SYM_W = 11;

  // burst states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_FILL = 3'd3;
  localparam [2:0] ST_TAIL = 3'd4;

  // data symbols per codeword at z = 32
  localparam [SYM_W-1:0] CW_SYMBOLS_QPSK = 11'd384;
  localparam [SYM_W-1:0] CW_SYMBOLS_8PSK = 11'd256;
  localparam [SYM_W-1:0] CW_SYMBOLS_16APSK = 11'd192;

  reg [       2:0] state_reg;
  reg [       2:0] state_next;
  reg [ SYM_W-1:0] sym_count_reg;
  reg [       7:0] cw_count_reg;
  reg [      11:0] np_count_reg;
  reg [       3:0] lp_count_reg;
  reg              in_pilot_reg;
  reg              gap_reg;
  reg              trunc_reg;
  reg              ready_sob_reg;
  reg              ready_data_reg;
  reg              ready_eob_reg;
  reg              ready_other_reg;

  reg              p_valid_reg;
  reg [KIND_W-1:0] p_kind_reg;
  reg              p_pilot_reg;
  reg              p_fill_reg;
  reg [  IQ_W-1:0] p_data_reg;

  reg [ SYM_W-1:0] cw_symbols;

  always @(*) begin
    case (mod)
      `HHB_MOD_8PSK: cw_symbols = CW_SYMBOLS_8PSK;
      `HHB_MOD_16APSK: cw_symbols = CW_SYMBOLS_16APSK;
      default: cw_symbols = CW_SYMBOLS_QPSK;
    endcase
    cw_symbols = cw_symbols << zsel;
  end

  wire is_sob = (s_sym_tkind == `HHB_KIND_SOB);
  wire is_eob = (s_sym_tkind == `HHB_KIND_EOB);
  wire is_data = (s_sym_tkind == `HHB_KIND_DATA);
  wire in_sob = s_sym_tvalid && is_sob;
  wire in_eob = s_sym_tvalid && is_eob;
  wire in_data = s_sym_tvalid && is_data;

  wire last_in_cw = (sym_count_reg == cw_symbols - 1'b1);
  wire last_cw = (cw_count_reg == ncw - 1'b1);
  wire last_data = last_in_cw && last_cw;
  wire block_end = (pilot_lp != 4'd0) && (np_count_reg + 1'b1 == pilot_np);
  wire pilot_end = (lp_count_reg + 1'b1 == pilot_lp);

  // admissions into the datapath
  wire take_job = (state_reg == ST_IDLE) && in_sob && job_valid && !eob_pending;
  wire take_sob = (state_reg == ST_SETUP) && setup_done && credit_ok;
  wire take_symbol = (state_reg == ST_RUN) && in_data && credit_ok && !gap_reg;
  wire take_fill = (state_reg == ST_FILL) && credit_ok;
  wire take_eob = (state_reg == ST_TAIL) && in_eob && credit_ok;
  wire take_data = (take_symbol && !in_pilot_reg) || take_fill;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (take_job) begin
          state_next = ST_SETUP;
        end
      end
      ST_SETUP: begin
        if (take_sob) begin
          state_next = empty ? ST_TAIL : ST_RUN;
        end
      end
      ST_RUN: begin
        if (in_eob) begin
          state_next = ST_FILL;
        end
      end
      ST_FILL: begin
        // the codeword count below ends the zero beats
      end
      default: begin
        if (take_eob) begin
          state_next = ST_IDLE;
        end
      end
    endcase
    if (take_data && last_data) begin
      state_next = ST_TAIL;
    end
  end

  // The ready of each beat kind is registered from the next state, so only the
  // select by s_sym_tkind lies between the kind inputs and s_sym_tready. Beats
  // outside a burst and after the last data symbol are dropped.
  wire idle_next = (state_next == ST_IDLE);
  wire run_next = (state_next == ST_RUN);
  wire tail_next = (state_next == ST_TAIL);

  always @(posedge clk) begin
    if (rst) begin
      ready_sob_reg   <= 1'b0;
      ready_data_reg  <= 1'b1;
      ready_eob_reg   <= 1'b1;
      ready_other_reg <= 1'b1;
    end else begin
      ready_sob_reg   <= run_next || tail_next;
      ready_data_reg  <= (run_next && credit_ok_next && !take_symbol) || idle_next || tail_next;
      ready_eob_reg   <= idle_next || (tail_next && credit_ok_next);
      ready_other_reg <= idle_next || run_next || tail_next;
    end
  end

  // in ST_SETUP the SOB that started the job is still offered, so its take
  // reads no kind
  wire kind_ready = is_data ? ready_data_reg : is_sob ? ready_sob_reg :
      is_eob ? ready_eob_reg : ready_other_reg;

  assign s_sym_tready = port_open && (take_sob || (s_sym_tvalid && kind_ready));

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_IDLE;
      sym_count_reg <= {SYM_W{1'b0}};
      cw_count_reg  <= 8'd0;
      np_count_reg  <= 12'd0;
      lp_count_reg  <= 4'd0;
      in_pilot_reg  <= 1'b0;
      gap_reg       <= 1'b0;
      trunc_reg     <= 1'b0;
    end else begin
      state_reg <= state_next;
      gap_reg   <= take_symbol;
      case (state_reg)
        ST_SETUP: begin
          if (take_sob) begin
            sym_count_reg <= {SYM_W{1'b0}};
            cw_count_reg  <= 8'd0;
            np_count_reg  <= 12'd0;
            lp_count_reg  <= 4'd0;
            in_pilot_reg  <= 1'b0;
            trunc_reg     <= 1'b0;
          end
        end
        ST_RUN: begin
          if (take_symbol && in_pilot_reg) begin
            lp_count_reg <= lp_count_reg + 1'b1;
            if (pilot_end) begin
              lp_count_reg <= 4'd0;
              in_pilot_reg <= 1'b0;
            end
          end else if (take_symbol) begin
            np_count_reg <= np_count_reg + 1'b1;
            if (block_end) begin
              np_count_reg <= 12'd0;
              in_pilot_reg <= 1'b1;
            end
          end else if (in_eob) begin
            trunc_reg <= 1'b1;
          end
        end
        default: begin
        end
      endcase

      // codeword position of data symbols and zero beats
      if (take_data) begin
        if (last_in_cw) begin
          sym_count_reg <= {SYM_W{1'b0}};
          cw_count_reg  <= cw_count_reg + 1'b1;
        end else begin
          sym_count_reg <= sym_count_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    p_kind_reg  <= take_sob ? `HHB_KIND_SOB : (take_eob ? `HHB_KIND_EOB : `HHB_KIND_DATA);
    p_pilot_reg <= take_symbol && in_pilot_reg;
    p_fill_reg  <= take_fill;
    p_data_reg  <= take_fill ? {IQ_W{1'b0}} : s_sym_tdata;
    if (rst) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= admit_next;
    end
  end

  assign job_pop     = take_job;
  assign burst_start = take_sob;
  assign trunc       = trunc_reg;
  assign admit_next  = take_sob || take_symbol || take_fill || take_eob;
  assign p_valid     = p_valid_reg;
  assign p_kind      = p_kind_reg;
  assign p_pilot     = p_pilot_reg;
  assign p_fill      = p_fill_reg;
  assign p_data      = p_data_reg;
  assign active      = (state_reg != ST_IDLE);

endmodule
