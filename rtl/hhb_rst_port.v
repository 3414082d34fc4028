// the valid outputs are due before the unit's reset tree settles, so the unit
// clears its valid flops with valid_rst from the first reset cycle, closes its
// readies with port_open, and resets the rest from a flop of the reset inputs
module hhb_rst_port (
    input  wire clk,
    input  wire rst_n,
    input  wire soft_rst,
    output wire rst_in,
    output wire rst,
    output wire valid_rst,
    output wire port_open
);

  reg rst_reg;

  assign rst_in    = !rst_n || soft_rst;
  assign rst       = rst_reg;
  assign valid_rst = rst_in || rst_reg;
  assign port_open = !rst_in && !rst_reg;

  always @(posedge clk) begin
    rst_reg <= rst_in;
  end

endmodule
