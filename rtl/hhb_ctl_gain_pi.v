module hhb_ctl_gain_pi #(
    parameter integer                       ENTRIES        = 32,
    parameter integer                       ROWS           = 8,
    parameter         [ENTRIES*ROWS*16-1:0] TIM_CORRECTION = {(ENTRIES * ROWS * 16) {1'b0}},
    parameter         [ENTRIES*ROWS*16-1:0] PLL_CORRECTION = {(ENTRIES * ROWS * 16) {1'b0}},
    parameter integer                       TIM_KD_SCALE   = 65536,
    parameter integer                       PLL_KD         = 4096,
    parameter integer                       A_W            = 28,
    parameter integer                       B_W            = 24,
    parameter integer                       N_W            = 64,
    parameter integer                       D_W            = 48,
    parameter integer                       COUNT_W        = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire               timing,
    input  wire [       15:0] bnts,
    input  wire [       15:0] damping,
    input  wire [       15:0] target,
    output wire               busy,
    output wire [       15:0] k1,
    output wire [       15:0] k2,
    output wire               op_start,
    output reg                op_divide,
    output reg  [COUNT_W-1:0] op_steps,
    output reg  [    A_W-1:0] op_a,
    output reg  [    B_W-1:0] op_b,
    output reg  [    N_W-1:0] op_n,
    output reg  [    D_W-1:0] op_d,
    input  wire               op_done,
    input  wire [    N_W-1:0] op_result
);

  localparam integer GAIN_W = 16;
  localparam integer INDEX_W = 5;
  localparam integer INDEX_SHIFT = 7;
  localparam integer DAMPING_SHIFT = 10;
  localparam [5:0] FIRST_ROW = 6'd8;
  localparam [5:0] LAST_ROW = 6'd15;
  localparam [2:0] LAST_ROW_INDEX = 3'd7;
  localparam integer LAST = ENTRIES - 1;
  localparam [8:0] LAST_INDEX = LAST[8:0];
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_KD = 4'd1;
  localparam [3:0] ST_ZZ = 4'd2;
  localparam [3:0] ST_NT = 4'd3;
  localparam [3:0] ST_THETA = 4'd4;
  localparam [3:0] ST_TT = 4'd5;
  localparam [3:0] ST_ZT = 4'd6;
  localparam [3:0] ST_DK = 4'd7;
  localparam [3:0] ST_N1 = 4'd8;
  localparam [3:0] ST_CC = 4'd9;
  localparam [3:0] ST_N2 = 4'd10;
  localparam [3:0] ST_K1 = 4'd11;
  localparam [3:0] ST_K2 = 4'd12;

  localparam [COUNT_W-1:0] STEPS_MUL16 = 5'd8;
  localparam [COUNT_W-1:0] STEPS_MUL24 = 5'd12;
  localparam [COUNT_W-1:0] STEPS_DIV16 = 5'd16;
  localparam [COUNT_W-1:0] STEPS_DIV24 = 5'd24;

  localparam [31:0] KD_SCALE_WORD = TIM_KD_SCALE;
  localparam [A_W-1:0] KD_SCALE_A = KD_SCALE_WORD[A_W-1:0];
  localparam [31:0] KD_FIXED_WORD = PLL_KD;
  localparam [GAIN_W-1:0] KD_FIXED_W = KD_FIXED_WORD[GAIN_W-1:0];

  reg [3:0] state_reg;
  reg issued_reg;
  reg [GAIN_W-1:0] kd_reg;
  reg [31:0] zz_reg;
  reg [31:0] nt_reg;
  reg [23:0] theta_reg;
  reg [23:0] t2_reg;
  reg [25:0] zt_reg;
  reg [43:0] dk_reg;
  reg [41:0] n1_reg;
  reg [GAIN_W-1:0] cc_reg;
  reg [39:0] n2_reg;
  reg [GAIN_W-1:0] k1_reg;
  reg [GAIN_W-1:0] k2_reg;

  // correction factor of the bandwidth and damping bin
  wire [8:0] bin = bnts[15:INDEX_SHIFT];
  wire [INDEX_W-1:0] index = (bin > LAST_INDEX) ? LAST_INDEX[INDEX_W-1:0] : bin[INDEX_W-1:0];
  wire [5:0] damping_bin = damping[15:DAMPING_SHIFT];
  wire [        2:0] row = (damping_bin < FIRST_ROW) ? 3'd0 :
      (damping_bin > LAST_ROW) ? LAST_ROW_INDEX : damping_bin[2:0];
  wire [GAIN_W-1:0] factor = timing ? TIM_CORRECTION[{row, index}*GAIN_W+:GAIN_W] :
      PLL_CORRECTION[{row, index}*GAIN_W+:GAIN_W];

  wire [34:0] theta_den = {1'b0, zz_reg, 2'b00} + (35'd1 << 28);
  wire [27:0] loop_den = (28'd1 << 24) + {1'b0, zt_reg, 1'b0} + {4'd0, t2_reg};

  // operands of the current step
  always @(*) begin
    op_divide = 1'b0;
    op_steps  = STEPS_MUL16;
    op_a      = {A_W{1'b0}};
    op_b      = {B_W{1'b0}};
    op_n      = {N_W{1'b0}};
    op_d      = {D_W{1'b0}};
    case (state_reg)
      ST_KD: begin
        op_a = KD_SCALE_A;
        op_b = {8'd0, target};
      end
      ST_ZZ: begin
        op_a = {12'd0, damping};
        op_b = {8'd0, damping};
      end
      ST_NT: begin
        op_a = {12'd0, damping};
        op_b = {8'd0, bnts};
      end
      ST_THETA: begin
        op_divide = 1'b1;
        op_steps  = STEPS_DIV24;
        op_n      = {8'd0, nt_reg, 24'd0};
        op_d      = {13'd0, theta_den};
      end
      ST_TT: begin
        op_steps = STEPS_MUL24;
        op_a     = {4'd0, theta_reg};
        op_b     = theta_reg;
      end
      ST_ZT: begin
        op_a = {4'd0, theta_reg};
        op_b = {8'd0, damping};
      end
      ST_DK: begin
        op_a = loop_den;
        op_b = {8'd0, kd_reg};
      end
      ST_N1: begin
        op_a = {2'd0, zt_reg};
        op_b = {8'd0, factor};
      end
      ST_CC: begin
        op_a = {12'd0, factor};
        op_b = {8'd0, factor};
      end
      ST_N2: begin
        op_a = {4'd0, t2_reg};
        op_b = {8'd0, cc_reg};
      end
      ST_K1: begin
        op_divide = 1'b1;
        op_steps  = STEPS_DIV16;
        op_n      = {6'd0, n1_reg, 16'd0} + {20'd0, dk_reg};
        op_d      = {3'd0, dk_reg, 1'b0};
      end
      ST_K2: begin
        op_divide = 1'b1;
        op_steps  = STEPS_DIV16;
        op_n      = {2'd0, n2_reg, 22'd0} + {20'd0, dk_reg};
        op_d      = {3'd0, dk_reg, 1'b0};
      end
      default: begin
        op_divide = 1'b0;
      end
    endcase
  end

  assign op_start = (state_reg != ST_IDLE) && !issued_reg && !start;

  // saturated kd from the target product
  wire [GAIN_W-1:0] kd_product = (op_result[N_W-1:32] != 0) ? GAIN_MAX : op_result[31:16];

  assign busy = (state_reg != ST_IDLE);
  assign k1   = k1_reg;
  assign k2   = k2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_IDLE;
      issued_reg <= 1'b0;
      kd_reg     <= {GAIN_W{1'b0}};
      zz_reg     <= 32'd0;
      nt_reg     <= 32'd0;
      theta_reg  <= 24'd0;
      t2_reg     <= 24'd0;
      zt_reg     <= 26'd0;
      dk_reg     <= 44'd0;
      n1_reg     <= 42'd0;
      cc_reg     <= {GAIN_W{1'b0}};
      n2_reg     <= 40'd0;
      k1_reg     <= {GAIN_W{1'b0}};
      k2_reg     <= {GAIN_W{1'b0}};
    end else if (start) begin
      // a new request restarts the sequence, the running step is abandoned
      state_reg  <= timing ? ST_KD : ST_ZZ;
      issued_reg <= 1'b0;
      kd_reg     <= KD_FIXED_W;
    end else if (state_reg != ST_IDLE) begin
      if (op_start) begin
        issued_reg <= 1'b1;
      end
      if (op_done && issued_reg) begin
        issued_reg <= 1'b0;
        case (state_reg)
          ST_KD: begin
            kd_reg    <= kd_product;
            state_reg <= ST_ZZ;
          end
          ST_ZZ: begin
            zz_reg    <= op_result[31:0];
            state_reg <= ST_NT;
          end
          ST_NT: begin
            nt_reg    <= op_result[31:0];
            state_reg <= ST_THETA;
          end
          ST_THETA: begin
            theta_reg <= op_result[23:0];
            state_reg <= ST_TT;
          end
          ST_TT: begin
            t2_reg    <= op_result[47:24];
            state_reg <= ST_ZT;
          end
          ST_ZT: begin
            zt_reg    <= op_result[39:14];
            state_reg <= ST_DK;
          end
          ST_DK: begin
            dk_reg    <= op_result[43:0];
            state_reg <= ST_N1;
          end
          ST_N1: begin
            n1_reg    <= op_result[41:0];
            state_reg <= ST_CC;
          end
          ST_CC: begin
            cc_reg    <= op_result[30:15];
            state_reg <= ST_N2;
          end
          ST_N2: begin
            n2_reg    <= op_result[39:0];
            state_reg <= ST_K1;
          end
          ST_K1: begin
            k1_reg    <= op_result[GAIN_W-1:0];
            state_reg <= ST_K2;
          end
          default: begin
            k2_reg    <= op_result[GAIN_W-1:0];
            state_reg <= ST_IDLE;
          end
        endcase
      end
    end
  end

endmodule
