module hhb_ctl_muldiv #(
    parameter integer A_W = 28,
    parameter integer B_W = 24,
    parameter integer N_W = 64,
    parameter integer D_W = 48,
    parameter integer Q_W = 24,
    parameter integer COUNT_W = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire               divide,
    input  wire [COUNT_W-1:0] steps,
    input  wire [    A_W-1:0] mul_a,
    input  wire [    B_W-1:0] mul_b,
    input  wire [    N_W-1:0] div_n,
    input  wire [    D_W-1:0] div_d,
    output wire               done,
    output wire [    N_W-1:0] result
);

  localparam integer P_W = A_W + B_W;
  localparam integer R_W = D_W + 1;

  reg               busy_reg;
  reg               done_reg;
  reg               load_reg;
  reg               check_reg;
  reg [    N_W-1:0] high_reg;
  reg               divide_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [    P_W-1:0] acc_reg;
  reg [    P_W-1:0] multiple_reg;
  reg [    P_W-1:0] multiple3_reg;
  reg [    B_W-1:0] digits_reg;
  reg [    N_W-1:0] dividend_reg;
  reg [    D_W-1:0] divisor_reg;
  reg [    D_W-1:0] rem_reg;
  reg [    Q_W-1:0] quotient_reg;

  // radix-4 multiply step
  reg [    P_W-1:0] addend;
  always @(*) begin
    case (digits_reg[1:0])
      2'd0: addend = {P_W{1'b0}};
      2'd1: addend = multiple_reg;
      2'd2: addend = {multiple_reg[P_W-2:0], 1'b0};
      default: addend = multiple3_reg;
    endcase
  end

  // restoring divide step
  wire [R_W-1:0] rem_shift = {rem_reg, dividend_reg[N_W-1]};
  wire [  R_W:0] rem_diff = {1'b0, rem_shift} - {2'b00, divisor_reg};
  wire           rem_fits = !rem_diff[R_W];

  // overflow when the quotient would not fit in steps bits
  wire           overflow = (high_reg >= {{(N_W - D_W) {1'b0}}, divisor_reg});

  assign done = done_reg;
  assign result = divide_reg ? {{(N_W - Q_W) {1'b0}}, quotient_reg} : {{(N_W - P_W) {1'b0}}, acc_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      done_reg      <= 1'b0;
      load_reg      <= 1'b0;
      check_reg     <= 1'b0;
      high_reg      <= {N_W{1'b0}};
      divide_reg    <= 1'b0;
      count_reg     <= {COUNT_W{1'b0}};
      acc_reg       <= {P_W{1'b0}};
      multiple_reg  <= {P_W{1'b0}};
      multiple3_reg <= {P_W{1'b0}};
      digits_reg    <= {B_W{1'b0}};
      dividend_reg  <= {N_W{1'b0}};
      divisor_reg   <= {D_W{1'b0}};
      rem_reg       <= {D_W{1'b0}};
      quotient_reg  <= {Q_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        divide_reg   <= divide;
        load_reg     <= 1'b1;
        check_reg    <= 1'b0;
        busy_reg     <= 1'b1;
        count_reg    <= steps;
        acc_reg      <= {P_W{1'b0}};
        multiple_reg <= {{B_W{1'b0}}, mul_a};
        digits_reg   <= mul_b;
        dividend_reg <= div_n;
        divisor_reg  <= div_d;
        quotient_reg <= {Q_W{1'b0}};
      end else if (load_reg) begin
        // split the dividend, then check the range in the next cycle
        load_reg      <= 1'b0;
        check_reg     <= divide_reg;
        multiple3_reg <= multiple_reg + {multiple_reg[P_W-2:0], 1'b0};
        if (divide_reg) begin
          high_reg     <= dividend_reg >> count_reg;
          dividend_reg <= dividend_reg << (N_W[COUNT_W:0] - {1'b0, count_reg});
        end
      end else if (check_reg) begin
        check_reg <= 1'b0;
        rem_reg   <= high_reg[D_W-1:0];
        if (overflow) begin
          // saturate without iterating
          quotient_reg <= {Q_W{1'b1}} >> (Q_W[COUNT_W:0] - {1'b0, count_reg});
          busy_reg     <= 1'b0;
          done_reg     <= 1'b1;
        end
      end else if (busy_reg) begin
        count_reg <= count_reg - 1'b1;
        if (divide_reg) begin
          dividend_reg <= {dividend_reg[N_W-2:0], 1'b0};
          rem_reg      <= rem_fits ? rem_diff[D_W-1:0] : rem_shift[D_W-1:0];
          quotient_reg <= {quotient_reg[Q_W-2:0], rem_fits};
        end else begin
          acc_reg       <= acc_reg + addend;
          multiple_reg  <= {multiple_reg[P_W-3:0], 2'b00};
          multiple3_reg <= {multiple3_reg[P_W-3:0], 2'b00};
          digits_reg    <= {2'b00, digits_reg[B_W-1:2]};
        end
        if (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

endmodule
