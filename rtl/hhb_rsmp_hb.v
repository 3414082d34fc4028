module hhb_rsmp_hb #(
    parameter integer SHARED = 0
) (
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
  localparam integer UNIQUE = 5;
  localparam integer ODD_DEPTH = 2 * UNIQUE - 1;
  localparam integer EVEN_DEPTH = 5;
  localparam integer PAIR_W = SMP_W + 1;
  localparam integer COEF_SLOT_W = 16;
  localparam integer DIGITS = COEF_SLOT_W + 1;
  localparam integer SUM_W = 33;
  localparam integer OUT_SHIFT = 16;
  localparam integer CENTER_SHIFT = 15;
  localparam integer LANES = (SHARED != 0) ? 1 : 2;
  localparam integer LATENCY = (SHARED != 0) ? 5 : 4;
  localparam signed [SUM_W-1:0] ROUND = 33'sd32768;

  // digit of the non-adjacent form, -1, 0 or 1 at each power of two
  function integer signed_digit;
    input [COEF_SLOT_W-1:0] value;
    input integer position;
    integer rest;
    integer digit;
    integer step;
    begin
      rest  = {{(32 - COEF_SLOT_W) {value[COEF_SLOT_W-1]}}, value};
      digit = 0;
      for (step = 0; step <= position; step = step + 1) begin
        if (rest[0] == 1'b0) begin
          digit = 0;
        end else if (rest[1] == 1'b0) begin
          digit = 1;
        end else begin
          digit = -1;
        end
        rest = (rest - digit) >>> 1;
      end
      signed_digit = digit;
    end
  endfunction


  // output phase, high when the newest sample has an odd index
  reg  odd_reg;
  wire fire = s_valid && (s_pair || odd_reg);
  wire even_in = s_valid && (s_pair || !odd_reg);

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

  // pre-added pairs and centre tap of each part, held from the fire cycle
  wire signed [PAIR_W-1:0] pair_out[0:1][0:UNIQUE-1];
  wire signed [SMP_W-1:0] center_out[0:1];
  wire [SMP_W-1:0] rounded[0:LANES-1];

  genvar part;
  genvar lane;
  genvar index;
  genvar position;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      // only odd-indexed samples meet non-zero taps, apart from the centre
      reg signed [SMP_W-1:0] odd_line_reg[0:ODD_DEPTH-1];
      reg signed [SMP_W-1:0] even_line_reg[0:EVEN_DEPTH-1];
      reg signed [SMP_W-1:0] odd_now[0:ODD_DEPTH];
      reg signed [PAIR_W-1:0] pair_reg[0:UNIQUE-1];
      reg signed [SMP_W-1:0] center_reg;

      wire signed [SMP_W-1:0] first = s_first[part*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] second = s_second[part*SMP_W+:SMP_W];
      integer k;

      // odd_now[k] is u[n - 2k] for the newest index n
      always @(*) begin
        odd_now[0] = s_pair ? second : first;
        for (k = 1; k <= ODD_DEPTH; k = k + 1) begin
          odd_now[k] = odd_line_reg[k-1];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          for (k = 0; k < ODD_DEPTH; k = k + 1) begin
            odd_line_reg[k] <= {SMP_W{1'b0}};
          end
          for (k = 0; k < EVEN_DEPTH; k = k + 1) begin
            even_line_reg[k] <= {SMP_W{1'b0}};
          end
        end else begin
          if (fire) begin
            for (k = 0; k < ODD_DEPTH; k = k + 1) begin
              odd_line_reg[k] <= odd_now[k];
            end
          end
          if (even_in) begin
            even_line_reg[0] <= first;
            for (k = 1; k < EVEN_DEPTH; k = k + 1) begin
              even_line_reg[k] <= even_line_reg[k-1];
            end
          end
        end
      end

      // symmetric pre-add, the centre is u[n - 9]
      always @(posedge clk) begin
        if (fire) begin
          for (k = 0; k < UNIQUE; k = k + 1) begin
            pair_reg[k] <= odd_now[k] + odd_now[ODD_DEPTH-k];
          end
          center_reg <= s_pair ? even_line_reg[EVEN_DEPTH-2] : even_line_reg[EVEN_DEPTH-1];
        end
      end

      for (index = 0; index < UNIQUE; index = index + 1) begin : g_out
        assign pair_out[part][index] = pair_reg[index];
      end
      assign center_out[part] = center_reg;
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [PAIR_W-1:0] pair_in[0:UNIQUE-1];
      wire signed [SMP_W-1:0] center_in;
      wire signed [SUM_W-1:0] prod_ext[0:UNIQUE-1];
      reg signed [SUM_W-1:0] partial_reg[0:1];
      reg signed [SUM_W-1:0] total_reg;

      if (SHARED != 0) begin : g_select
        // I goes through in the cycle after the fire and Q in the next, which
        // holds because a halfband fed one sample at a time fires every other one
        reg second_part_reg;

        always @(posedge clk) begin
          if (rst) begin
            second_part_reg <= 1'b0;
          end else begin
            second_part_reg <= valid_pipe_reg[0];
          end
        end

        for (index = 0; index < UNIQUE; index = index + 1) begin : g_tap
          assign pair_in[index] = second_part_reg ? pair_out[1][index] : pair_out[0][index];
        end
        assign center_in = second_part_reg ? center_out[1] : center_out[0];
      end else begin : g_fixed
        for (index = 0; index < UNIQUE; index = index + 1) begin : g_tap
          assign pair_in[index] = pair_out[lane][index];
        end
        assign center_in = center_out[lane];
      end

      // each product is a sum of shifted pairs, one per non-zero digit, which
      // takes fewer adders than the binary digits of the taps
      for (index = 0; index < UNIQUE; index = index + 1) begin : g_tap
        localparam signed [COEF_SLOT_W-1:0] COEF = rsmp_hb_tap(index);

        wire signed [SUM_W-1:0] pair_ext = {
          {(SUM_W - PAIR_W) {pair_in[index][PAIR_W-1]}}, pair_in[index]
        };
        wire signed [SUM_W-1:0] running[0:DIGITS];

        assign running[0] = {SUM_W{1'b0}};

        for (position = 0; position < DIGITS; position = position + 1) begin : g_digit
          localparam integer DIGIT = signed_digit(COEF, position);

          if (DIGIT > 0) begin : g_add
            assign running[position+1] = running[position] + (pair_ext <<< position);
          end else if (DIGIT < 0) begin : g_sub
            assign running[position+1] = running[position] - (pair_ext <<< position);
          end else begin : g_skip
            assign running[position+1] = running[position];
          end
        end

        assign prod_ext[index] = running[DIGITS];
      end

      // sum, the centre tap is 2^15
      wire signed [SUM_W-1:0] center_ext = {
        {(SUM_W - SMP_W - CENTER_SHIFT) {center_in[SMP_W-1]}}, center_in, {CENTER_SHIFT{1'b0}}
      };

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
          .out_data(rounded[lane])
      );
    end

    if (SHARED != 0) begin : g_join
      reg [SMP_W-1:0] first_part_reg;

      always @(posedge clk) begin
        if (valid_pipe_reg[LATENCY-2]) begin
          first_part_reg <= rounded[0];
        end
      end

      assign m_data = {rounded[0], first_part_reg};
    end else begin : g_join
      assign m_data = {rounded[1], rounded[0]};
    end
  endgenerate

endmodule
