module hhb_rsmp_fir (
    input  wire        clk,
    input  wire        rst,
    // a_R[k] sits sign-extended in 16 bits, of which only its range is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [63:0] coef,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_valid,
    input  wire [31:0] s_data,
    output wire        m_valid,
    output wire [31:0] m_data
);

  // the halfband taps of the shared table are used in hhb_rsmp_hb only
  /* verilator lint_off UNUSEDPARAM */
  `include "gen/hhb_rsmp_tables.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SMP_W = 16;
  localparam integer TAPS = 7;
  localparam integer UNIQUE = 4;
  localparam integer PAIR_W = SMP_W + 1;
  localparam integer SLOT_W = 16;
  localparam integer SUM_W = 32;
  localparam integer OUT_SHIFT = 14;
  localparam integer LATENCY = 4;
  localparam signed [SUM_W-1:0] ROUND = 32'sd8192;

  reg [LATENCY-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_valid};
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];

  genvar part;
  genvar index;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      // tap k holds v[j - k] for the newest index j
      reg signed [SMP_W-1:0] tap_reg[0:TAPS-1];
      reg signed [SMP_W-1:0] tap_next[0:TAPS-1];
      reg signed [PAIR_W-1:0] pair_reg[0:UNIQUE-1];
      reg [UNIQUE*SUM_W-1:0] prod_reg;
      reg signed [SUM_W-1:0] total_reg;
      wire [SMP_W-1:0] rounded;

      integer k;

      always @(*) begin
        tap_next[0] = s_data[part*SMP_W+:SMP_W];
        for (k = 1; k < TAPS; k = k + 1) begin
          tap_next[k] = tap_reg[k-1];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          for (k = 0; k < TAPS; k = k + 1) begin
            tap_reg[k] <= {SMP_W{1'b0}};
          end
        end else if (s_valid) begin
          for (k = 0; k < TAPS; k = k + 1) begin
            tap_reg[k] <= tap_next[k];
          end
        end
      end

      // symmetric pre-add, the centre tap stands alone
      always @(posedge clk) begin
        if (s_valid) begin
          for (k = 0; k < UNIQUE - 1; k = k + 1) begin
            pair_reg[k] <= tap_next[k] + tap_next[TAPS-1-k];
          end
          pair_reg[UNIQUE-1] <= {tap_next[UNIQUE-1][SMP_W-1], tap_next[UNIQUE-1]};
        end
      end

      wire signed [SUM_W-1:0] prod_ext[0:UNIQUE-1];

      for (index = 0; index < UNIQUE; index = index + 1) begin : g_tap
        localparam integer COEF_W = rsmp_droop_width(index);

        hhb_rsmp_booth #(
            .DATA_W(PAIR_W),
            .COEF_W(COEF_W),
            .OUT_W (SUM_W)
        ) u_product (
            .data   (pair_reg[index]),
            .coef   (coef[index*SLOT_W+:COEF_W]),
            .product(prod_ext[index])
        );
      end

      // products registered before the sum
      always @(posedge clk) begin
        for (k = 0; k < UNIQUE; k = k + 1) begin
          prod_reg[k*SUM_W+:SUM_W] <= prod_ext[k];
        end
        total_reg <= prod_reg[0*SUM_W+:SUM_W] + prod_reg[1*SUM_W+:SUM_W] +
            prod_reg[2*SUM_W+:SUM_W] + prod_reg[3*SUM_W+:SUM_W] + ROUND;
      end

      // round and saturate
      hhb_rsmp_sat #(
          .IN_W (SUM_W),
          .SHIFT(OUT_SHIFT),
          .OUT_W(SMP_W)
      ) u_sat (
          .clk     (clk),
          .in_data (total_reg),
          .out_data(rounded)
      );

      assign m_data[part*SMP_W+:SMP_W] = rounded;
    end
  endgenerate

endmodule
