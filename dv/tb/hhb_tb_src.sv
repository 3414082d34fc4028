`timescale 1ns / 1ps

module hhb_tb_src (
    input  wire           clk,
    input  wire           go,
    output reg     [31:0] tdata,
    output reg            tvalid,
    output reg            sync,
    output reg     [47:0] samples_sent,
    output reg            done,
    output integer        errors
);

  string         dir;
  integer        fd;
  integer        count;
  reg            valid_in;
  reg            sync_in;
  // bits above each 12-bit component are replaced by the sign extension
  // verilator lint_off UNUSEDSIGNAL
  reg     [31:0] data_in;
  // verilator lint_on UNUSEDSIGNAL

  // sign-extend both 12-bit components
  function automatic [31:0] extend(input reg [11:0] i_part, input reg [11:0] q_part);
    extend = {{4{q_part[11]}}, q_part, {4{i_part[11]}}, i_part};
  endfunction

  initial begin
    tdata        = 32'd0;
    tvalid       = 1'b0;
    sync         = 1'b0;
    samples_sent = 48'd0;
    done         = 1'b0;
    errors       = 0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    fd = $fopen({dir, "/samples.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR src: cannot open %s/samples.txt", dir);
      errors = 1;
      done   = 1'b1;
    end else begin
      while (go !== 1'b1) @(posedge clk);
      count = $fscanf(fd, "%h %h %h\n", valid_in, sync_in, data_in);
      while (count == 3) begin
        tvalid <= valid_in;
        sync   <= sync_in;
        tdata  <= valid_in ? extend(data_in[11:0], data_in[27:16]) : 32'd0;
        @(posedge clk);
        if (valid_in) samples_sent = samples_sent + 48'd1;
        count = $fscanf(fd, "%h %h %h\n", valid_in, sync_in, data_in);
      end
      tvalid <= 1'b0;
      sync   <= 1'b0;
      tdata  <= 32'd0;
      done   <= 1'b1;
    end
  end

endmodule
