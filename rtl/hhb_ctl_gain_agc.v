module hhb_ctl_gain_agc #(
    parameter integer                  ENTRIES    = 32,
    parameter         [ENTRIES*16-1:0] CORRECTION = {(ENTRIES * 16) {1'b0}},
    parameter integer                  A_W        = 28,
    parameter integer                  B_W        = 24,
    parameter integer                  N_W        = 64,
    parameter integer                  D_W        = 48,
    parameter integer                  COUNT_W    = 5,
    parameter integer                  RESULT_W   = 34
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                start,
    input  wire                cancel,
    input  wire [        15:0] bnts,
    input  wire [        15:0] target,
    output wire                busy,
    output wire [        15:0] gain,
    output wire                op_start,
    output reg                 op_divide,
    output reg  [ COUNT_W-1:0] op_steps,
    output reg  [     A_W-1:0] op_a,
    output reg  [     B_W-1:0] op_b,
    output reg  [     N_W-1:0] op_n,
    output reg  [     D_W-1:0] op_d,
    input  wire                op_done,
    input  wire [RESULT_W-1:0] op_result
);

  localparam integer GAIN_W = 16;

  localparam integer INDEX_SHIFT = 7;
  localparam integer INDEX_W = 5;
  localparam [31:0] LAST = ENTRIES - 1;
  localparam [15:0] LAST_INDEX = LAST[15:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_NUM = 2'd1;
  localparam [1:0] ST_DEN = 2'd2;
  localparam [1:0] ST_GAIN = 2'd3;

  localparam [COUNT_W-1:0] STEPS_MUL16 = 5'd8;
  localparam [COUNT_W-1:0] STEPS_DIV16 = 5'd16;

  reg  [        1:0] state_reg;
  reg                issued_reg;
  reg  [       31:0] num_reg;
  reg  [       33:0] den_reg;
  reg  [ GAIN_W-1:0] gain_reg;

  // 1 + 2 BnTs, LSB 2^-16
  wire [       17:0] one_plus = (18'd1 << 16) + {1'b0, bnts, 1'b0};

  // delay correction, LSB 2^-15
  wire [       15:0] column = bnts >> INDEX_SHIFT;
  wire [INDEX_W-1:0] index = (column > LAST_INDEX) ? LAST_INDEX[INDEX_W-1:0] : column[INDEX_W-1:0];
  wire [       15:0] factor = CORRECTION[index*16+:16];

  always @(*) begin
    op_divide = 1'b0;
    op_steps  = STEPS_MUL16;
    op_a      = {A_W{1'b0}};
    op_b      = {B_W{1'b0}};
    op_n      = {N_W{1'b0}};
    op_d      = {D_W{1'b0}};
    case (state_reg)
      ST_NUM: begin
        op_a = {12'd0, bnts};
        op_b = {8'd0, factor};
      end
      ST_DEN: begin
        op_a = {10'd0, one_plus};
        op_b = {8'd0, target};
      end
      ST_GAIN: begin
        // round to nearest as floor((2 N + D) / (2 D))
        op_divide = 1'b1;
        op_steps  = STEPS_DIV16;
        op_n      = {15'd0, num_reg, 17'd0} + {30'd0, den_reg};
        op_d      = {13'd0, den_reg, 1'b0};
      end
      default: begin
        op_divide = 1'b0;
      end
    endcase
  end

  assign op_start = (state_reg != ST_IDLE) && !issued_reg && !start && !cancel;

  assign busy = (state_reg != ST_IDLE);
  assign gain = gain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_IDLE;
      issued_reg <= 1'b0;
      num_reg    <= 32'd0;
      den_reg    <= 34'd0;
      gain_reg   <= {GAIN_W{1'b0}};
    end else if (start) begin
      state_reg  <= ST_NUM;
      issued_reg <= 1'b0;
    end else if (cancel) begin
      state_reg  <= ST_IDLE;
      issued_reg <= 1'b0;
    end else if (state_reg != ST_IDLE) begin
      if (op_start) begin
        issued_reg <= 1'b1;
      end
      if (op_done && issued_reg) begin
        issued_reg <= 1'b0;
        case (state_reg)
          ST_NUM: begin
            num_reg   <= op_result[31:0];
            state_reg <= ST_DEN;
          end
          ST_DEN: begin
            den_reg   <= op_result[33:0];
            state_reg <= ST_GAIN;
          end
          default: begin
            gain_reg  <= op_result[GAIN_W-1:0];
            state_reg <= ST_IDLE;
          end
        endcase
      end
    end
  end

endmodule
