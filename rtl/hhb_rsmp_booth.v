module hhb_rsmp_booth #(
    parameter integer DATA_W = 17,
    parameter integer COEF_W = 16,
    parameter integer OUT_W  = 32
) (
    input  wire [DATA_W-1:0] data,
    input  wire [COEF_W-1:0] coef,
    output wire [ OUT_W-1:0] product
);

  localparam integer DIGITS = COEF_W / 2;

  // radix-4 digits of the coefficient in -2..2, a negative row is inverted and
  // takes its one from the carry word at the digit's lowest bit
  wire [COEF_W:0] bits = {coef, 1'b0};
  wire signed [OUT_W-1:0] data_ext = {{(OUT_W - DATA_W) {data[DATA_W-1]}}, data};
  wire [DIGITS-1:0] negative;
  wire [OUT_W-1:0] carry;
  wire signed [OUT_W-1:0] running[0:DIGITS];

  genvar digit;
  genvar position;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] group = bits[2*digit+:3];
      wire one = group[1] ^ group[0];
      wire two = (group == 3'b100) || (group == 3'b011);
      wire signed [OUT_W-1:0] magnitude = two ? (data_ext <<< 1) : one ? data_ext : {OUT_W{1'b0}};
      wire signed [OUT_W-1:0] row = negative[digit] ? ~magnitude : magnitude;

      assign negative[digit]  = group[2];
      assign running[digit+1] = running[digit] + (row <<< (2 * digit));
    end

    for (position = 0; position < OUT_W; position = position + 1) begin : g_carry
      if (position % 2 == 0 && position / 2 < DIGITS) begin : g_sign
        assign carry[position] = negative[position/2];
      end else begin : g_zero
        assign carry[position] = 1'b0;
      end
    end
  endgenerate

  assign running[0] = carry;
  assign product = running[DIGITS];

endmodule
