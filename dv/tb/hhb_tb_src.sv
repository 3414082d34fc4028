`timescale 1ns / 1ps

module hhb_tb_src (
    input  wire           clk,
    input  wire           go,
    output reg     [31:0] tdata,
    output reg            tvalid,
    output reg            sync,
    output reg            reset,
    output reg     [47:0] samples_sent,
    output integer        lines_sent,
    output reg            done,
    output integer        errors
);

  string         dir;
  integer        fd;
  integer        count;
  reg            valid_in;
  reg            sync_in;
  reg     [ 3:0] control_in;
  // bits above each 12-bit component are replaced by the sign extension
  // verilator lint_off UNUSEDSIGNAL
  reg     [31:0] data_in;
  // verilator lint_on UNUSEDSIGNAL

  // sign-extend both 12-bit components
  function automatic [31:0] extend(input reg [11:0] i_part, input reg [11:0] q_part);
    extend = {{4{q_part[11]}}, q_part, {4{i_part[11]}}, i_part};
  endfunction

  // a line is valid, sync, data and control, where control bit 0 holds rst_n low
  initial begin
    tdata        = 32'd0;
    tvalid       = 1'b0;
    sync         = 1'b0;
    reset        = 1'b0;
    samples_sent = 48'd0;
    lines_sent   = 0;
    done         = 1'b0;
    errors       = 0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    fd = $fopen({dir, "/samples.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR src: cannot open %s/samples.txt", dir);
      errors = 1;
      done   = 1'b1;
    end else begin
      // with random initial values, go is only valid once the master has set it at time 0
      @(posedge clk);
      while (go !== 1'b1) @(posedge clk);
      count = $fscanf(fd, "%h %h %h %h\n", valid_in, sync_in, data_in, control_in);
      while (count == 4) begin
        tvalid <= valid_in;
        sync   <= sync_in;
        reset  <= control_in[0];
        tdata  <= valid_in ? extend(data_in[11:0], data_in[27:16]) : 32'd0;
        lines_sent = lines_sent + 1;
        @(posedge clk);
        if (valid_in) samples_sent = samples_sent + 48'd1;
        count = $fscanf(fd, "%h %h %h %h\n", valid_in, sync_in, data_in, control_in);
      end
      if (count > 0) begin
        $display("ERROR src: unparsed line after line %0d", lines_sent);
        errors = errors + 1;
      end
      tvalid <= 1'b0;
      sync   <= 1'b0;
      reset  <= 1'b0;
      tdata  <= 32'd0;
      done   <= 1'b1;
    end
  end

endmodule
