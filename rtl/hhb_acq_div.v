module hhb_acq_div #(
    parameter integer NUM_W = 48,
    parameter integer DEN_W = 32
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             start,
    input  wire [NUM_W-1:0] num,
    input  wire [DEN_W-1:0] den,
    output wire             done,
    output wire [     15:0] quotient
);

  localparam integer QUO_W = 16;
  localparam integer HIGH_W = NUM_W - QUO_W;
  localparam integer REM_W = DEN_W + 1;
  localparam [QUO_W-1:0] QUO_MAX = {QUO_W{1'b1}};
  localparam [3:0] LAST_STEP = 4'd15;

  reg             run_reg;
  reg             done_reg;
  reg [      3:0] step_reg;
  reg [REM_W-1:0] rem_reg;
  reg [QUO_W-1:0] low_reg;
  reg [DEN_W-1:0] den_reg;
  reg [QUO_W-1:0] quo_reg;

  localparam integer CMP_W = HIGH_W + DEN_W;

  wire [CMP_W-1:0] num_high = {{DEN_W{1'b0}}, num[NUM_W-1:QUO_W]};
  wire [CMP_W-1:0] den_wide = {{HIGH_W{1'b0}}, den};
  wire saturate = (den == {DEN_W{1'b0}}) || (num_high >= den_wide);

  // restoring step
  wire [REM_W:0] shifted = {rem_reg, low_reg[QUO_W-1]};
  wire [REM_W:0] trial = shifted - {2'b00, den_reg};
  wire take = !trial[REM_W];

  always @(posedge clk) begin
    if (rst) begin
      run_reg  <= 1'b0;
      done_reg <= 1'b0;
      step_reg <= 4'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        run_reg  <= !saturate;
        done_reg <= saturate;
        step_reg <= 4'd0;
      end else if (run_reg) begin
        step_reg <= step_reg + 4'd1;
        if (step_reg == LAST_STEP) begin
          run_reg  <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      rem_reg <= num_high[REM_W-1:0];
      low_reg <= num[QUO_W-1:0];
      den_reg <= den;
      quo_reg <= saturate ? QUO_MAX : {QUO_W{1'b0}};
    end else if (run_reg) begin
      rem_reg <= take ? trial[REM_W-1:0] : shifted[REM_W-1:0];
      low_reg <= {low_reg[QUO_W-2:0], 1'b0};
      quo_reg <= {quo_reg[QUO_W-2:0], take};
    end
  end

  assign done = done_reg;
  assign quotient = quo_reg;

endmodule
