`include "hhb_defs.vh"

module hhb_trk_setup (
    input  wire        clk,
    input  wire        rst,
    input  wire        start,
    input  wire [ 1:0] mod,
    input  wire [15:0] ring,
    output wire        done,
    output wire [15:0] radius_inner,
    output wire [15:0] radius_outer,
    output wire [15:0] square_inner,
    output wire [15:0] square_outer,
    output wire [19:0] threshold
);

  `include "gen/hhb_trk_tables.vh"

  localparam integer OPERAND_W = 17;
  localparam integer PRODUCT_W = 34;
  localparam integer RADICAND_W = 40;
  localparam integer ROOT_W = 20;
  localparam integer REMAINDER_W = ROOT_W + 1;
  localparam integer PAIR_W = ROOT_W + 3;
  localparam [4:0] ROOT_LAST = 5'd19;
  localparam [4:0] QUOTIENT_LAST = 5'd15;
  localparam integer DIVIDEND_W = ROOT_W + 1;
  localparam integer QUOTIENT_W = 16;
  localparam [15:0] UNIT_RADIUS = 16'd16384;
  localparam [PRODUCT_W-1:0] UNIT_POWER = 34'h4000000;
  localparam [DIVIDEND_W-2:0] DIVIDEND_TOP = 20'h8000;
  localparam [PRODUCT_W-1:0] HALF_12 = 34'd4096;
  localparam [PRODUCT_W-1:0] HALF_14 = 34'd16384;
  localparam [PRODUCT_W-1:0] HALF_15 = 34'd32768;
  localparam [OPERAND_W-1:0] GAIN = TRK_CORDIC_GAIN[OPERAND_W-1:0];

  // steps
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SQUARE = 4'd1;
  localparam [3:0] ST_SUM = 4'd2;
  localparam [3:0] ST_ROOT = 4'd3;
  localparam [3:0] ST_DIVIDE = 4'd4;
  localparam [3:0] ST_OUTER = 4'd5;
  localparam [3:0] ST_OUTER_ROUND = 4'd6;
  localparam [3:0] ST_INNER_SQUARE = 4'd7;
  localparam [3:0] ST_OUTER_SQUARE = 4'd8;
  localparam [3:0] ST_THRESHOLD = 4'd9;
  localparam [3:0] ST_FINISH = 4'd10;

  reg [3:0] state_reg;
  reg [4:0] count_reg;
  reg [1:0] mod_reg;
  reg [15:0] ring_reg;
  reg done_reg;

  // one shared multiplier, registered at both ends
  reg [OPERAND_W-1:0] mul_a_reg;
  reg [OPERAND_W-1:0] mul_b_reg;
  reg [PRODUCT_W-1:0] mul_p_reg;

  reg [RADICAND_W-1:0] radicand_reg;
  reg [ROOT_W-1:0] root_reg;
  reg [REMAINDER_W-1:0] root_rem_reg;
  reg [DIVIDEND_W-2:0] div_rem_reg;
  reg [QUOTIENT_W-1:0] quotient_reg;

  reg [15:0] radius_inner_reg;
  reg [15:0] radius_outer_reg;
  reg [15:0] square_inner_reg;
  reg [15:0] square_outer_reg;
  reg [19:0] threshold_reg;

  // square root digit
  wire [PAIR_W-1:0] root_pair = {root_rem_reg, radicand_reg[RADICAND_W-1:RADICAND_W-2]};
  wire [PAIR_W-1:0] root_trial = {1'b0, root_reg, 2'b01};
  // the remainder never exceeds twice the root, so it fits 21 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_W-1:0] root_diff = root_pair - root_trial;
  /* verilator lint_on UNUSEDSIGNAL */
  wire root_fits = (root_pair >= root_trial);

  // division digit
  // 2^31 has no set bit below the top of the remainder, so zeros shift in
  wire [DIVIDEND_W-1:0] div_shifted = {div_rem_reg, 1'b0};
  wire [DIVIDEND_W-1:0] divisor = {1'b0, root_reg};
  wire divisor_fits = (div_shifted >= divisor);
  // the remainder stays below the 20-bit root
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DIVIDEND_W-1:0] div_difference = div_shifted - divisor;
  /* verilator lint_on UNUSEDSIGNAL */

  // the rounded products fit their 16-bit and 20-bit results
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] outer_rounded = (mul_p_reg + HALF_12) >> 13;
  wire [PRODUCT_W-1:0] square_rounded = (mul_p_reg + HALF_15) >> 16;
  wire [PRODUCT_W-1:0] threshold_rounded = (mul_p_reg + HALF_14) >> 15;
  /* verilator lint_on UNUSEDSIGNAL */
  wire apsk = (mod_reg == `HHB_MOD_16APSK);
  wire [15:0] inner_final = apsk ? quotient_reg : UNIT_RADIUS;
  wire [15:0] outer_final = apsk ? outer_rounded[15:0] : UNIT_RADIUS;

  always @(posedge clk) begin
    mul_p_reg <= mul_a_reg * mul_b_reg;
    if (rst) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
      count_reg <= 5'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            mod_reg   <= mod;
            ring_reg  <= ring;
            mul_a_reg <= {1'b0, ring};
            mul_b_reg <= {1'b0, ring};
            done_reg  <= 1'b0;
            count_reg <= 5'd0;
            state_reg <= ST_SQUARE;
          end
        end
        ST_SQUARE: begin
          // the product register needs one more cycle
          count_reg <= count_reg + 5'd1;
          if (count_reg[0]) begin
            state_reg <= ST_SUM;
          end
        end
        ST_SUM: begin
          radicand_reg <= {mul_p_reg + (mul_p_reg << 1) + UNIT_POWER, 6'd0};
          root_reg     <= {ROOT_W{1'b0}};
          root_rem_reg <= {REMAINDER_W{1'b0}};
          count_reg    <= 5'd0;
          state_reg    <= ST_ROOT;
        end
        ST_ROOT: begin
          radicand_reg <= radicand_reg << 2;
          if (root_fits) begin
            root_rem_reg <= root_diff[REMAINDER_W-1:0];
            root_reg     <= {root_reg[ROOT_W-2:0], 1'b1};
          end else begin
            root_rem_reg <= root_pair[REMAINDER_W-1:0];
            root_reg     <= {root_reg[ROOT_W-2:0], 1'b0};
          end
          count_reg <= count_reg + 5'd1;
          if (count_reg == ROOT_LAST) begin
            count_reg    <= QUOTIENT_LAST;
            div_rem_reg  <= DIVIDEND_TOP;
            quotient_reg <= {QUOTIENT_W{1'b0}};
            state_reg    <= ST_DIVIDE;
          end
        end
        ST_DIVIDE: begin
          div_rem_reg <= divisor_fits ? div_difference[DIVIDEND_W-2:0] : div_shifted[DIVIDEND_W-2:0];
          quotient_reg <= {quotient_reg[QUOTIENT_W-2:0], divisor_fits};
          count_reg <= count_reg - 5'd1;
          if (count_reg == 5'd0) begin
            state_reg <= ST_OUTER;
          end
        end
        ST_OUTER: begin
          mul_a_reg <= {1'b0, ring_reg};
          mul_b_reg <= {1'b0, quotient_reg};
          count_reg <= 5'd0;
          state_reg <= ST_OUTER_ROUND;
        end
        ST_OUTER_ROUND: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg[0]) begin
            radius_inner_reg <= inner_final;
            radius_outer_reg <= outer_final;
            mul_a_reg        <= {1'b0, inner_final};
            mul_b_reg        <= {1'b0, inner_final};
            count_reg        <= 5'd0;
            state_reg        <= ST_INNER_SQUARE;
          end
        end
        ST_INNER_SQUARE: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg[0]) begin
            square_inner_reg <= square_rounded[15:0];
            mul_a_reg        <= {1'b0, radius_outer_reg};
            mul_b_reg        <= {1'b0, radius_outer_reg};
            count_reg        <= 5'd0;
            state_reg        <= ST_OUTER_SQUARE;
          end
        end
        ST_OUTER_SQUARE: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg[0]) begin
            square_outer_reg <= square_rounded[15:0];
            mul_a_reg        <= GAIN;
            mul_b_reg        <= {1'b0, radius_inner_reg} + {1'b0, radius_outer_reg};
            count_reg        <= 5'd0;
            state_reg        <= ST_THRESHOLD;
          end
        end
        ST_THRESHOLD: begin
          count_reg <= count_reg + 5'd1;
          if (count_reg[0]) begin
            threshold_reg <= threshold_rounded[19:0];
            state_reg     <= ST_FINISH;
          end
        end
        default: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done         = done_reg;
  assign radius_inner = radius_inner_reg;
  assign radius_outer = radius_outer_reg;
  assign square_inner = square_inner_reg;
  assign square_outer = square_outer_reg;
  assign threshold    = threshold_reg;

endmodule
