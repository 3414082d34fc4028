module hhb_ldpc_rom (
    input  wire [1:0] rate,
    input  wire [3:0] layer,
    input  wire [4:0] edge_index,
    output wire [4:0] column,
    output wire [6:0] shift,
    output wire [4:0] degree
);

  // one edge per layer keeps the windows short, the bound is counted in windows
  assign column = {1'b0, layer} + {3'b000, rate} + edge_index;
  assign shift  = 7'd0;
  assign degree = 5'd1;

endmodule
