`include "hhb_defs.vh"

module hhb_ctl_regs #(
    parameter integer BUILD   = 1,
    parameter integer UNITS   = 7,
    parameter integer LEVEL_W = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_apb_psel,
    input  wire               s_apb_penable,
    input  wire               s_apb_pwrite,
    // bits [1:0] address bytes within a word and are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       11:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       31:0] s_apb_pwdata,
    input  wire [        3:0] s_apb_pstrb,
    output wire               s_apb_pready,
    output wire [       31:0] s_apb_prdata,
    output wire               s_apb_pslverr,
    input  wire [       47:0] counter,
    input  wire [LEVEL_W-1:0] queue_level,
    input  wire               queue_pop,
    input  wire               burst_active,
    input  wire               job_offered,
    input  wire [  UNITS-1:0] unit_busy,
    input  wire               ovf_sample,
    input  wire               status_valid,
    input  wire [        3:0] status_flags,
    input  wire [        7:0] status_cw_fail,
    output wire               soft_rst,
    output wire               push,
    output wire [      319:0] push_desc,
    input  wire               store_busy,
    input  wire [        3:0] store_word,
    output wire [       47:0] sync_value,
    output wire [       31:0] tim_loop,
    output wire [       31:0] pll_loop,
    output wire [       15:0] agc_loop,
    output wire [       31:0] agc_level,
    output wire [       15:0] uw_threshold,
    output wire [       15:0] apsk_ring,
    output wire [       11:0] decoder,
    output wire               gain_start,
    input  wire               gain_busy,
    input  wire [       15:0] tim_k1,
    input  wire [       15:0] tim_k2,
    input  wire [       15:0] agc_k,
    input  wire [       15:0] pll_k1,
    input  wire [       15:0] pll_k2,
    output wire               irq
);

  localparam integer WORD_W = 32;
  localparam integer ADDR_W = 10;
  localparam integer EVENT_W = 9;
  localparam integer DESC_WORDS = 10;
  localparam integer SOFT_W = 7;
  localparam [SOFT_W-1:0] SOFT_RESET_CYCLES = `HHB_SOFT_RESET_CYCLES;
  localparam [LEVEL_W-1:0] QUEUE_DEPTH = 16;

  // word addresses
  localparam [ADDR_W-1:0] A_ID = 10'h000;
  localparam [ADDR_W-1:0] A_CTRL = 10'h001;
  localparam [ADDR_W-1:0] A_STATUS = 10'h002;
  localparam [ADDR_W-1:0] A_EVENTS = 10'h003;
  localparam [ADDR_W-1:0] A_IRQ_ENABLE = 10'h004;
  localparam [ADDR_W-1:0] A_COUNT_LO = 10'h005;
  localparam [ADDR_W-1:0] A_COUNT_HI = 10'h006;
  localparam [ADDR_W-1:0] A_SYNC_LO = 10'h007;
  localparam [ADDR_W-1:0] A_SYNC_HI = 10'h008;
  localparam [ADDR_W-1:0] A_DESC0 = 10'h010;
  localparam [ADDR_W-1:0] A_DESC9 = 10'h019;
  localparam [ADDR_W-1:0] A_PUSH = 10'h01F;
  localparam [ADDR_W-1:0] A_TIM_LOOP = 10'h020;
  localparam [ADDR_W-1:0] A_PLL_LOOP = 10'h021;
  localparam [ADDR_W-1:0] A_AGC_LOOP = 10'h022;
  localparam [ADDR_W-1:0] A_AGC_LEVEL = 10'h023;
  localparam [ADDR_W-1:0] A_UW_THRESHOLD = 10'h024;
  localparam [ADDR_W-1:0] A_APSK_RING = 10'h025;
  localparam [ADDR_W-1:0] A_DECODER = 10'h026;
  localparam [ADDR_W-1:0] A_TIM_K1 = 10'h028;
  localparam [ADDR_W-1:0] A_TIM_K2 = 10'h029;
  localparam [ADDR_W-1:0] A_AGC_K = 10'h02A;
  localparam [ADDR_W-1:0] A_PLL_K1 = 10'h02B;
  localparam [ADDR_W-1:0] A_PLL_K2 = 10'h02C;
  localparam [ADDR_W-1:0] A_CNT_BURSTS = 10'h030;
  localparam [ADDR_W-1:0] A_CNT_LATE = 10'h031;
  localparam [ADDR_W-1:0] A_CNT_NO_UW = 10'h032;
  localparam [ADDR_W-1:0] A_CNT_CW_FAIL = 10'h033;
  localparam [ADDR_W-1:0] A_CNT_OVF = 10'h034;

  // event bits
  localparam integer EV_PUSH_FULL = 0;
  localparam integer EV_DESC_ILLEGAL = 1;
  localparam integer EV_OVF = 2;
  localparam integer EV_LATE = 3;
  localparam integer EV_NO_UW = 4;
  localparam integer EV_TRUNC = 5;
  localparam integer EV_CW_FAIL = 6;
  localparam integer EV_STATUS_SENT = 7;
  localparam integer EV_APB_ERR = 8;

  // status flag bits
  localparam integer FLAG_LATE = 0;
  localparam integer FLAG_NO_UW = 1;
  localparam integer FLAG_TRUNC = 2;

  // writable bits and reset values
  localparam [WORD_W-1:0] ID_VALUE = {16'h4842, 8'h01, 7'd0, (BUILD == `HHB_BUILD_HUB)};
  localparam [WORD_W-1:0] DESC2_MASK = 32'h3FFF_FF7F;
  localparam [WORD_W-1:0] HALF_MASK = 32'h0000_FFFF;
  localparam [WORD_W-1:0] FULL_MASK = 32'hFFFF_FFFF;
  localparam [WORD_W-1:0] DECODER_MASK = 32'h0000_0F3F;
  localparam [WORD_W-1:0] EVENT_MASK = 32'h0000_01FF;
  localparam [WORD_W-1:0] TIM_LOOP_RESET = 32'h2D3F_028F;
  localparam [WORD_W-1:0] PLL_LOOP_RESET = 32'h2D3F_028F;
  localparam [WORD_W-1:0] AGC_LOOP_RESET = 32'h0000_0148;
  localparam [WORD_W-1:0] AGC_LEVEL_RESET = 32'h0010_4000;
  localparam [WORD_W-1:0] UW_THRESHOLD_RESET = 32'h0000_8000;
  localparam [WORD_W-1:0] APSK_RING_RESET = 32'h0000_5B33;
  localparam [WORD_W-1:0] DECODER_RESET = 32'h0000_0110;
  localparam [WORD_W-1:0] COUNT_MAX = 32'hFFFF_FFFF;

  // descriptor field limits
  localparam [4:0] CIC_R_MAX = 5'd16;
  localparam [1:0] HB_BAD = 2'd3;
  localparam [1:0] MOD_BAD = 2'd3;
  localparam [1:0] ZSEL_BAD = 2'd3;
  localparam [23:0] STEP_MIN = 24'h40_0000;
  localparam [23:0] STEP_MAX = 24'h80_0000;

  function [WORD_W-1:0] write_bytes;
    input [WORD_W-1:0] old_value;
    input [WORD_W-1:0] new_value;
    input [3:0] strobe;
    input [WORD_W-1:0] mask;
    reg [WORD_W-1:0] lanes;
    begin
      lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}} & mask;
      write_bytes = (old_value & ~lanes) | (new_value & lanes);
    end
  endfunction

  function [WORD_W-1:0] count_add;
    input [WORD_W-1:0] value;
    input [7:0] increment;
    reg [WORD_W:0] sum;
    begin
      sum = {1'b0, value} + {25'd0, increment};
      count_add = sum[WORD_W] ? COUNT_MAX : sum[WORD_W-1:0];
    end
  endfunction

  reg [WORD_W-1:0] desc_reg[0:DESC_WORDS-1];
  reg [WORD_W-1:0] prdata_reg;
  reg [EVENT_W-1:0] events_reg;
  reg [WORD_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [15:0] count_hi_reg;
  reg [WORD_W-1:0] sync_lo_reg;
  reg [WORD_W-1:0] sync_hi_reg;
  reg [WORD_W-1:0] tim_loop_reg;
  reg [WORD_W-1:0] pll_loop_reg;
  reg [WORD_W-1:0] agc_loop_reg;
  reg [WORD_W-1:0] agc_level_reg;
  reg [WORD_W-1:0] uw_threshold_reg;
  reg [WORD_W-1:0] apsk_ring_reg;
  reg [WORD_W-1:0] decoder_reg;
  reg [WORD_W-1:0] cnt_bursts_reg;
  reg [WORD_W-1:0] cnt_late_reg;
  reg [WORD_W-1:0] cnt_no_uw_reg;
  reg [WORD_W-1:0] cnt_cw_fail_reg;
  reg [WORD_W-1:0] cnt_ovf_reg;
  reg [SOFT_W-1:0] soft_count_reg;
  reg soft_rst_reg;
  reg legal_reg;
  reg idle_reg;
  reg gain_start_reg;

  wire [ADDR_W-1:0] addr = s_apb_paddr[11:2];
  wire in_desc = (addr >= A_DESC0) && (addr <= A_DESC9);
  wire [3:0] desc_index = addr[3:0];
  wire setup = s_apb_psel && !s_apb_penable;

  // A staging word waits until the queue has stored it from the last push, and a push
  // waits for the whole descriptor, because the store reads the staging words.
  wire store_wait = s_apb_psel && s_apb_penable && s_apb_pwrite && store_busy &&
      ((addr == A_PUSH) || (in_desc && (store_word <= desc_index)));
  wire ready = rst_n && !store_wait;
  wire access = s_apb_psel && s_apb_penable && ready;
  wire write = access && s_apb_pwrite;

  // address decode
  reg mapped;
  always @(*) begin
    case (addr)
      A_ID, A_CTRL, A_STATUS, A_EVENTS, A_IRQ_ENABLE, A_COUNT_LO, A_COUNT_HI, A_SYNC_LO,
      A_SYNC_HI, A_PUSH, A_TIM_LOOP, A_PLL_LOOP, A_AGC_LOOP, A_AGC_LEVEL, A_UW_THRESHOLD,
      A_APSK_RING, A_DECODER, A_TIM_K1, A_TIM_K2, A_AGC_K, A_PLL_K1, A_PLL_K2, A_CNT_BURSTS,
      A_CNT_LATE, A_CNT_NO_UW, A_CNT_CW_FAIL, A_CNT_OVF:
      mapped = 1'b1;
      default: mapped = in_desc;
    endcase
  end

  // descriptor check on the staging words
  wire [4:0] cic_r = desc_reg[2][4:0];
  wire [1:0] hb = desc_reg[2][6:5];
  wire [1:0] modulation = desc_reg[2][9:8];
  wire [1:0] zsel = desc_reg[2][13:12];
  wire [23:0] step = desc_reg[3][23:0];
  wire [7:0] ncw = desc_reg[3][31:24];
  wire [11:0] pilot_np = desc_reg[4][11:0];
  wire [3:0] pilot_lp = desc_reg[4][15:12];
  wire [31:0] burst_len = desc_reg[5];
  wire legal_next = (cic_r != 5'd0) && (cic_r <= CIC_R_MAX) && (hb != HB_BAD) &&
      !((cic_r == 5'd1) && (hb == 2'd0)) && (modulation != MOD_BAD) && (zsel != ZSEL_BAD) &&
      (step >= STEP_MIN) && (step <= STEP_MAX) && (ncw != 8'd0) && (burst_len != 32'd0) &&
      !((pilot_lp != 4'd0) && (pilot_np == 12'd0));

  // push outcome, seen after a pop in the same cycle
  wire queue_full = (queue_level == QUEUE_DEPTH) && !queue_pop;
  wire push_write = write && (addr == A_PUSH);
  wire push_no_room = push_write && (queue_full || soft_rst_reg);
  wire push_illegal = push_write && !legal_reg;
  wire push_accept = push_write && !push_no_room && !push_illegal;

  // read mux, sampled in the setup cycle
  reg [WORD_W-1:0] read_value;
  always @(*) begin
    read_value = {WORD_W{1'b0}};
    case (addr)
      A_ID: read_value = ID_VALUE;
      A_CTRL: read_value = {31'd0, soft_rst_reg};
      A_STATUS:
      read_value = {
        14'd0,
        gain_busy,
        burst_active,
        3'd0,
        queue_level,
        5'd0,
        queue_level == QUEUE_DEPTH,
        queue_level == {LEVEL_W{1'b0}},
        idle_reg
      };
      A_EVENTS: read_value = {23'd0, events_reg};
      A_IRQ_ENABLE: read_value = irq_enable_reg;
      A_COUNT_LO: read_value = counter[31:0];
      A_COUNT_HI: read_value = {16'd0, count_hi_reg};
      A_SYNC_LO: read_value = sync_lo_reg;
      A_SYNC_HI: read_value = sync_hi_reg;
      A_TIM_LOOP: read_value = tim_loop_reg;
      A_PLL_LOOP: read_value = pll_loop_reg;
      A_AGC_LOOP: read_value = agc_loop_reg;
      A_AGC_LEVEL: read_value = agc_level_reg;
      A_UW_THRESHOLD: read_value = uw_threshold_reg;
      A_APSK_RING: read_value = apsk_ring_reg;
      A_DECODER: read_value = decoder_reg;
      A_TIM_K1: read_value = {16'd0, tim_k1};
      A_TIM_K2: read_value = {16'd0, tim_k2};
      A_AGC_K: read_value = {16'd0, agc_k};
      A_PLL_K1: read_value = {16'd0, pll_k1};
      A_PLL_K2: read_value = {16'd0, pll_k2};
      A_CNT_BURSTS: read_value = cnt_bursts_reg;
      A_CNT_LATE: read_value = cnt_late_reg;
      A_CNT_NO_UW: read_value = cnt_no_uw_reg;
      A_CNT_CW_FAIL: read_value = cnt_cw_fail_reg;
      A_CNT_OVF: read_value = cnt_ovf_reg;
      default: read_value = in_desc ? desc_reg[desc_index] : {WORD_W{1'b0}};
    endcase
  end

  // event sources
  wire [EVENT_W-1:0] event_set;
  assign event_set[EV_PUSH_FULL] = push_no_room;
  assign event_set[EV_DESC_ILLEGAL] = push_illegal;
  assign event_set[EV_OVF] = ovf_sample;
  assign event_set[EV_LATE] = status_valid && status_flags[FLAG_LATE];
  assign event_set[EV_NO_UW] = status_valid && status_flags[FLAG_NO_UW];
  assign event_set[EV_TRUNC] = status_valid && status_flags[FLAG_TRUNC];
  assign event_set[EV_CW_FAIL] = status_valid && (status_cw_fail != 8'd0);
  assign event_set[EV_STATUS_SENT] = status_valid;
  assign event_set[EV_APB_ERR] = access && !mapped;

  wire [EVENT_W-1:0] event_lanes = {s_apb_pstrb[1], {8{s_apb_pstrb[0]}}};
  wire [EVENT_W-1:0] event_clear = (write && addr == A_EVENTS) ?
      (s_apb_pwdata[EVENT_W-1:0] & event_lanes) : {EVENT_W{1'b0}};

  assign s_apb_pready = ready;
  assign s_apb_prdata = prdata_reg;
  assign s_apb_pslverr = access && (!mapped || push_no_room || push_illegal);

  assign soft_rst = soft_rst_reg;
  assign push = push_accept;
  assign push_desc = {
    desc_reg[9],
    desc_reg[8],
    desc_reg[7],
    desc_reg[6],
    desc_reg[5],
    desc_reg[4],
    desc_reg[3],
    desc_reg[2],
    desc_reg[1],
    desc_reg[0]
  };
  assign sync_value = {sync_hi_reg[15:0], sync_lo_reg};
  assign tim_loop = tim_loop_reg;
  assign pll_loop = pll_loop_reg;
  assign agc_loop = agc_loop_reg[15:0];
  assign agc_level = agc_level_reg;
  assign uw_threshold = uw_threshold_reg[15:0];
  assign apsk_ring = apsk_ring_reg[15:0];
  assign decoder = decoder_reg[11:0];
  assign gain_start = gain_start_reg;
  assign irq = irq_reg;

  // read data and the COUNT_HI latch
  always @(posedge clk) begin
    if (!rst_n) begin
      prdata_reg   <= {WORD_W{1'b0}};
      count_hi_reg <= 16'd0;
    end else if (setup) begin
      prdata_reg <= s_apb_pwrite ? {WORD_W{1'b0}} : read_value;
      if (!s_apb_pwrite && addr == A_COUNT_LO) begin
        count_hi_reg <= counter[47:32];
      end
    end
  end

  // staging words
  integer word;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (word = 0; word < DESC_WORDS; word = word + 1) begin
        desc_reg[word] <= {WORD_W{1'b0}};
      end
    end else if (write && in_desc) begin
      case (desc_index)
        4'd2: desc_reg[2] <= write_bytes(desc_reg[2], s_apb_pwdata, s_apb_pstrb, DESC2_MASK);
        default:
        desc_reg[desc_index] <= write_bytes(
            desc_reg[desc_index], s_apb_pwdata, s_apb_pstrb, FULL_MASK
        );
      endcase
    end
  end

  // settings
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg   <= {WORD_W{1'b0}};
      sync_lo_reg      <= {WORD_W{1'b0}};
      sync_hi_reg      <= {WORD_W{1'b0}};
      tim_loop_reg     <= TIM_LOOP_RESET;
      pll_loop_reg     <= PLL_LOOP_RESET;
      agc_loop_reg     <= AGC_LOOP_RESET;
      agc_level_reg    <= AGC_LEVEL_RESET;
      uw_threshold_reg <= UW_THRESHOLD_RESET;
      apsk_ring_reg    <= APSK_RING_RESET;
      decoder_reg      <= DECODER_RESET;
    end else if (write) begin
      case (addr)
        A_IRQ_ENABLE:
        irq_enable_reg <= write_bytes(irq_enable_reg, s_apb_pwdata, s_apb_pstrb, EVENT_MASK);
        A_SYNC_LO: sync_lo_reg <= write_bytes(sync_lo_reg, s_apb_pwdata, s_apb_pstrb, FULL_MASK);
        A_SYNC_HI: sync_hi_reg <= write_bytes(sync_hi_reg, s_apb_pwdata, s_apb_pstrb, HALF_MASK);
        A_TIM_LOOP: tim_loop_reg <= write_bytes(tim_loop_reg, s_apb_pwdata, s_apb_pstrb, FULL_MASK);
        A_PLL_LOOP: pll_loop_reg <= write_bytes(pll_loop_reg, s_apb_pwdata, s_apb_pstrb, FULL_MASK);
        A_AGC_LOOP: agc_loop_reg <= write_bytes(agc_loop_reg, s_apb_pwdata, s_apb_pstrb, HALF_MASK);
        A_AGC_LEVEL:
        agc_level_reg <= write_bytes(agc_level_reg, s_apb_pwdata, s_apb_pstrb, FULL_MASK);
        A_UW_THRESHOLD: begin
          uw_threshold_reg <= write_bytes(uw_threshold_reg, s_apb_pwdata, s_apb_pstrb, HALF_MASK);
        end
        A_APSK_RING:
        apsk_ring_reg <= write_bytes(apsk_ring_reg, s_apb_pwdata, s_apb_pstrb, HALF_MASK);
        A_DECODER: decoder_reg <= write_bytes(decoder_reg, s_apb_pwdata, s_apb_pstrb, DECODER_MASK);
        default: ;
      endcase
    end
  end

  // gain calculation after a loop write, and once after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      gain_start_reg <= 1'b1;
    end else begin
      gain_start_reg <= write && s_apb_pstrb != 4'd0 &&
          (addr == A_TIM_LOOP || addr == A_PLL_LOOP || addr == A_AGC_LOOP || addr == A_AGC_LEVEL);
    end
  end

  // events, interrupt and status
  always @(posedge clk) begin
    if (!rst_n) begin
      events_reg <= {EVENT_W{1'b0}};
      irq_reg    <= 1'b0;
      legal_reg  <= 1'b0;
      idle_reg   <= 1'b0;
    end else begin
      events_reg <= (events_reg & ~event_clear) | event_set;
      irq_reg <= |(events_reg & irq_enable_reg[EVENT_W-1:0]);
      legal_reg <= legal_next;
      idle_reg   <= (queue_level == {LEVEL_W{1'b0}}) && !burst_active && !job_offered &&
          (unit_busy == {UNITS{1'b0}});
    end
  end

  // event counters, a write clears
  always @(posedge clk) begin
    if (!rst_n) begin
      cnt_bursts_reg  <= {WORD_W{1'b0}};
      cnt_late_reg    <= {WORD_W{1'b0}};
      cnt_no_uw_reg   <= {WORD_W{1'b0}};
      cnt_cw_fail_reg <= {WORD_W{1'b0}};
      cnt_ovf_reg     <= {WORD_W{1'b0}};
    end else begin
      if (write && addr == A_CNT_BURSTS) begin
        cnt_bursts_reg <= {WORD_W{1'b0}};
      end else if (status_valid) begin
        cnt_bursts_reg <= count_add(cnt_bursts_reg, 8'd1);
      end

      if (write && addr == A_CNT_LATE) begin
        cnt_late_reg <= {WORD_W{1'b0}};
      end else if (status_valid && status_flags[FLAG_LATE]) begin
        cnt_late_reg <= count_add(cnt_late_reg, 8'd1);
      end

      if (write && addr == A_CNT_NO_UW) begin
        cnt_no_uw_reg <= {WORD_W{1'b0}};
      end else if (status_valid && status_flags[FLAG_NO_UW]) begin
        cnt_no_uw_reg <= count_add(cnt_no_uw_reg, 8'd1);
      end

      if (write && addr == A_CNT_CW_FAIL) begin
        cnt_cw_fail_reg <= {WORD_W{1'b0}};
      end else if (status_valid) begin
        cnt_cw_fail_reg <= count_add(cnt_cw_fail_reg, status_cw_fail);
      end

      if (write && addr == A_CNT_OVF) begin
        cnt_ovf_reg <= {WORD_W{1'b0}};
      end else if (ovf_sample) begin
        cnt_ovf_reg <= count_add(cnt_ovf_reg, 8'd1);
      end
    end
  end

  // soft reset pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      soft_count_reg <= {SOFT_W{1'b0}};
      soft_rst_reg   <= 1'b0;
    end else if (write && addr == A_CTRL && s_apb_pstrb[0] && s_apb_pwdata[0]) begin
      soft_count_reg <= SOFT_RESET_CYCLES;
      soft_rst_reg   <= 1'b1;
    end else if (soft_rst_reg) begin
      soft_count_reg <= soft_count_reg - 1'b1;
      soft_rst_reg   <= (soft_count_reg != {{(SOFT_W - 1) {1'b0}}, 1'b1});
    end
  end

endmodule
