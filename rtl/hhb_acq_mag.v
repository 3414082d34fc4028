module hhb_acq_mag #(
    parameter integer IN_W   = 32,
    parameter integer SIDE_W = 48
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     in_valid,
    input  wire signed [  IN_W-1:0] in_x,
    input  wire signed [  IN_W-1:0] in_y,
    input  wire        [SIDE_W-1:0] in_side,
    output wire                     out_valid,
    output wire        [  IN_W+2:0] out_magnitude,
    output wire        [SIDE_W-1:0] out_side,
    output wire                     busy
);

  localparam integer GUARD = 2;
  localparam integer WORK_W = IN_W + 5;
  localparam integer STEPS = 16;

  reg                      valid_reg                                         [0:STEPS];
  reg signed  [WORK_W-1:0] x_reg                                             [0:STEPS];
  reg signed  [WORK_W-1:0] y_reg                                             [0:STEPS];
  reg         [SIDE_W-1:0] side_reg                                          [0:STEPS];

  // fold into the right half-plane
  wire                     flip = in_x[IN_W-1];
  wire signed [WORK_W-1:0] x_wide = {{(WORK_W - IN_W) {in_x[IN_W-1]}}, in_x};
  wire signed [WORK_W-1:0] y_wide = {{(WORK_W - IN_W) {in_y[IN_W-1]}}, in_y};

  always @(posedge clk) begin
    if (rst) begin
      valid_reg[0] <= 1'b0;
    end else begin
      valid_reg[0] <= in_valid;
    end
  end

  always @(posedge clk) begin
    x_reg[0]    <= (flip ? -x_wide : x_wide) <<< GUARD;
    y_reg[0]    <= (flip ? -y_wide : y_wide) <<< GUARD;
    side_reg[0] <= in_side;
  end

  // micro-rotations, one per stage
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire down = !y_reg[step][WORK_W-1];
      wire signed [WORK_W-1:0] x_shift = x_reg[step] >>> step;
      wire signed [WORK_W-1:0] y_shift = y_reg[step] >>> step;

      always @(posedge clk) begin
        if (rst) begin
          valid_reg[step+1] <= 1'b0;
        end else begin
          valid_reg[step+1] <= valid_reg[step];
        end
      end

      always @(posedge clk) begin
        x_reg[step+1]    <= down ? x_reg[step] + y_shift : x_reg[step] - y_shift;
        y_reg[step+1]    <= down ? y_reg[step] - x_shift : y_reg[step] + x_shift;
        side_reg[step+1] <= side_reg[step];
      end
    end
  endgenerate

  // the top bits only repeat the sign, which is zero after vectoring
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WORK_W-1:0] x_out = x_reg[STEPS] >>> GUARD;
  /* verilator lint_on UNUSEDSIGNAL */

  reg any_valid;
  integer stage;
  always @(*) begin
    any_valid = 1'b0;
    for (stage = 0; stage <= STEPS; stage = stage + 1) begin
      any_valid = any_valid | valid_reg[stage];
    end
  end

  assign out_valid = valid_reg[STEPS];
  assign out_magnitude = x_out[IN_W+2:0];
  assign out_side = side_reg[STEPS];
  assign busy = any_valid;

endmodule
