module hhb_rsmp_hb (
    input  wire        clk,
    input  wire        rst,
    input  wire        s_valid,
    input  wire        s_pair,
    input  wire [31:0] s_first,
    input  wire [31:0] s_second,
    output wire        m_valid,
    output wire [31:0] m_data
);

  `include "gen/hhb_rsmp_tables.vh"

  localparam integer SMP_W = 16;
  localparam integer TAPS = 19;
  localparam integer CENTER = 9;
  localparam integer UNIQUE = 5;
  localparam integer PAIR_W = SMP_W + 1;
  localparam integer COEF_W = 16;
  localparam integer PROD_W = PAIR_W + COEF_W;
  localparam integer SUM_W = PROD_W + 3;
  localparam integer OUT_SHIFT = 16;
  localparam integer LATENCY = 5;
  localparam integer CENTER_SHIFT = 15;
  localparam signed [SUM_W-1:0] ROUND = 36'sd32768;

  wire signed [COEF_W-1:0] coef[0:UNIQUE-1];
  assign coef[0] = RSMP_HB_C0;
  assign coef[1] = RSMP_HB_C1;
  assign coef[2] = RSMP_HB_C2;
  assign coef[3] = RSMP_HB_C3;
  assign coef[4] = RSMP_HB_C4;

  // output phase, high when the newest sample has an odd index
  reg  odd_reg;
  wire fire = s_valid && (s_pair || odd_reg);

  always @(posedge clk) begin
    if (rst) begin
      odd_reg <= 1'b0;
    end else if (s_valid && !s_pair) begin
      odd_reg <= !odd_reg;
    end
  end

  reg [LATENCY-1:0] valid_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], fire};
    end
  end

  assign m_valid = valid_pipe_reg[LATENCY-1];

  genvar part;
  genvar index;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      // tap k holds u[n - k] for the newest index n
      reg signed [SMP_W-1:0] tap_reg[0:TAPS-1];
      reg signed [SMP_W-1:0] tap_next[0:TAPS-1];
      reg signed [PAIR_W-1:0] pair_reg[0:UNIQUE-1];
      reg signed [SMP_W-1:0] center_reg;
      reg signed [PROD_W-1:0] prod_reg[0:UNIQUE-1];
      reg signed [SMP_W-1:0] center_delay_reg;
      reg signed [SUM_W-1:0] partial_reg[0:1];
      reg signed [SUM_W-1:0] total_reg;
      wire [SMP_W-1:0] rounded;

      wire signed [SMP_W-1:0] first = s_first[part*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] second = s_second[part*SMP_W+:SMP_W];
      integer k;

      // delay line after this cycle's samples
      always @(*) begin
        if (s_pair) begin
          tap_next[0] = second;
          tap_next[1] = first;
          for (k = 2; k < TAPS; k = k + 1) begin
            tap_next[k] = tap_reg[k-2];
          end
        end else begin
          tap_next[0] = first;
          for (k = 1; k < TAPS; k = k + 1) begin
            tap_next[k] = tap_reg[k-1];
          end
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

      // symmetric pre-add
      always @(posedge clk) begin
        if (fire) begin
          for (k = 0; k < UNIQUE; k = k + 1) begin
            pair_reg[k] <= tap_next[2*k] + tap_next[TAPS-1-2*k];
          end
          center_reg <= tap_next[CENTER];
        end
      end

      // products
      always @(posedge clk) begin
        for (k = 0; k < UNIQUE; k = k + 1) begin
          prod_reg[k] <= pair_reg[k] * coef[k];
        end
        center_delay_reg <= center_reg;
      end

      // sum, centre tap is 2^15
      wire signed [SUM_W-1:0] prod_ext[0:UNIQUE-1];
      wire signed [SUM_W-1:0] center_ext = {
        {(SUM_W - SMP_W - CENTER_SHIFT) {center_delay_reg[SMP_W-1]}},
        center_delay_reg,
        {CENTER_SHIFT{1'b0}}
      };

      for (index = 0; index < UNIQUE; index = index + 1) begin : g_ext
        assign prod_ext[index] = {{(SUM_W - PROD_W) {prod_reg[index][PROD_W-1]}}, prod_reg[index]};
      end

      always @(posedge clk) begin
        partial_reg[0] <= prod_ext[0] + prod_ext[1] + prod_ext[2] + ROUND;
        partial_reg[1] <= prod_ext[3] + prod_ext[4] + center_ext;
        total_reg <= partial_reg[0] + partial_reg[1];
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
