`timescale 1ns / 1ps

// the monitor reads its next expected beat at the same edge as it compares
// verilator lint_off BLKSEQ

module hhb_tb_mon #(
    parameter integer W = 32,
    parameter string NAME = "stream",
    parameter integer OPTIONAL = 0
) (
    input  wire         clk,
    input  wire         valid,
    input  wire         ready,
    input  wire [  2:0] kind,
    input  wire [W-1:0] data,
    input  wire         check_end,
    output reg          done,
    output wire [ 31:0] errors,
    output wire [ 31:0] beats
);

  integer         error_count;
  integer         beat_count;
  string          path;
  string          dir;
  integer         fd;
  integer         count;
  reg     [  2:0] exp_kind;
  reg     [W-1:0] exp_data;
  reg             have_exp;
  reg             exp_optional;
  reg             reported;
  integer         dump;
  integer         dump_fd;

  // with OPTIONAL set, a third column marks the beats the design may leave out
  task automatic fetch;
    begin
      exp_optional = 1'b0;
      if (OPTIONAL != 0) begin
        count = $fscanf(fd, "%h %h %h\n", exp_kind, exp_data, exp_optional);
        have_exp = (count == 3);
      end else begin
        count = $fscanf(fd, "%h %h\n", exp_kind, exp_data);
        have_exp = (count == 2);
      end
      done = !have_exp;
    end
  endtask

  initial begin
    error_count = 0;
    beat_count  = 0;
    reported    = 1'b0;
    have_exp    = 1'b0;
    done        = 1'b0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    path = {dir, "/", NAME, ".txt"};
    fd   = $fopen(path, "r");
    if (!$value$plusargs("dump=%d", dump)) dump = 0;
    dump_fd = (dump != 0) ? $fopen({dir, "/", NAME, ".observed.txt"}, "w") : 0;
    if (fd == 0) begin
      $display("ERROR %s: cannot open %s", NAME, path);
      error_count = 1;
      done = 1'b1;
    end else begin
      fetch();
    end
  end

  // compare every transfer in order, sampled half a cycle ahead of its edge
  always @(negedge clk) begin
    if (valid === 1'b1 && ready === 1'b1 && dump_fd != 0) begin
      $fdisplay(dump_fd, "%h %h", kind, data);
    end
    if (valid === 1'b1 && ready === 1'b1 && fd != 0) begin
      // skip the optional beats that the design left out
      while (have_exp && exp_optional && kind !== exp_kind) fetch();
      if (!have_exp) begin
        if (!reported) begin
          $display("ERROR %s: extra beat %0d, observed kind %0d data %h", NAME, beat_count, kind,
                   data);
        end
        reported = 1'b1;
        error_count = error_count + 1;
      end else begin
        if (kind !== exp_kind || data !== exp_data) begin
          if (!reported) begin
            $display("ERROR %s: mismatch at beat %0d", NAME, beat_count);
            $display("  expected kind %0d data %h", exp_kind, exp_data);
            $display("  observed kind %0d data %h", kind, data);
          end
          reported = 1'b1;
          error_count = error_count + 1;
        end
        fetch();
      end
      beat_count = beat_count + 1;
    end
  end

  assign errors = error_count;
  assign beats  = beat_count;

  // missing beats at the end of the test
  always @(posedge check_end) begin
    if (have_exp) begin
      $display("ERROR %s: missing beats from beat %0d on", NAME, beat_count);
      error_count = error_count + 1;
    end
  end

endmodule

// verilator lint_on BLKSEQ
