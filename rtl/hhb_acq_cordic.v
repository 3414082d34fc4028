module hhb_acq_cordic #(
    parameter integer IN_W = 40
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   start,
    input  wire signed [IN_W-1:0] x,
    input  wire signed [IN_W-1:0] y,
    output wire                   done,
    output wire        [IN_W+2:0] magnitude,
    output wire signed [    23:0] angle
);

  `include "hhb_acq_tables.vh"

  localparam integer GUARD = 2;
  localparam integer WORK_W = IN_W + 5;
  localparam integer ANGLE_W = 24;
  localparam [4:0] LAST_STEP = 5'd19;
  localparam signed [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};

  reg                       run_reg;
  reg                       done_reg;
  reg         [        4:0] step_reg;
  reg signed  [ WORK_W-1:0] x_reg;
  reg signed  [ WORK_W-1:0] y_reg;
  reg signed  [ANGLE_W-1:0] z_reg;

  // left half-plane inputs are turned by half a turn first
  wire                      flip = x[IN_W-1];
  wire signed [ WORK_W-1:0] x_wide = {{(WORK_W - IN_W) {x[IN_W-1]}}, x};
  wire signed [ WORK_W-1:0] y_wide = {{(WORK_W - IN_W) {y[IN_W-1]}}, y};
  wire signed [ WORK_W-1:0] x_start = (flip ? -x_wide : x_wide) <<< GUARD;
  wire signed [ WORK_W-1:0] y_start = (flip ? -y_wide : y_wide) <<< GUARD;

  // one micro-rotation per clock
  wire signed [ WORK_W-1:0] x_shift = x_reg >>> step_reg;
  wire signed [ WORK_W-1:0] y_shift = y_reg >>> step_reg;
  wire signed [ANGLE_W-1:0] step_angle = {2'b00, acq_atan(step_reg)};
  wire                      down = !y_reg[WORK_W-1];

  always @(posedge clk) begin
    if (rst) begin
      run_reg  <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= 5'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        run_reg  <= 1'b1;
        step_reg <= 5'd0;
      end else if (run_reg) begin
        step_reg <= step_reg + 5'd1;
        if (step_reg == LAST_STEP) begin
          run_reg  <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      x_reg <= x_start;
      y_reg <= y_start;
      z_reg <= flip ? HALF_TURN : {ANGLE_W{1'b0}};
    end else if (run_reg) begin
      x_reg <= down ? x_reg + y_shift : x_reg - y_shift;
      y_reg <= down ? y_reg - x_shift : y_reg + x_shift;
      z_reg <= down ? z_reg + step_angle : z_reg - step_angle;
    end
  end

  // the top bits only repeat the sign, which is zero after vectoring
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WORK_W-1:0] x_out = x_reg >>> GUARD;
  /* verilator lint_on UNUSEDSIGNAL */

  assign done = done_reg;
  assign magnitude = x_out[IN_W+2:0];
  assign angle = z_reg;

endmodule
