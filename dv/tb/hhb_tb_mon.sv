`timescale 1ns / 1ps

// the monitor reads its next expected beat at the same edge as it compares
// verilator lint_off BLKSEQ

module hhb_tb_mon #(
    parameter integer W = 32,
    parameter string NAME = "stream",
    parameter integer OPTIONAL = 0,
    parameter integer ABORT = 0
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

  localparam [2:0] KIND_GROUP = 3'd7;
  localparam integer STATUS_WORDS = 6;
  localparam integer BEAT_W = 50;
  localparam integer FREE_MAX = (ABORT != 0) ? 8192 : 1;
  localparam integer STATUS_LATE = 16;
  localparam integer STATUS_OVF = 19;
  localparam integer STATUS_ABORT = 20;

  integer         error_count;
  integer         beat_count;
  string          path;
  string          dir;
  integer         fd;
  integer         count;
  reg     [  2:0] exp_kind;
  reg     [W-1:0] exp_data;
  reg     [  2:0] exp_flags;
  reg             exp_optional;
  reg             exp_cut;
  reg             exp_first;
  reg             have_exp;
  reg             reported;
  reg             matched;
  integer         dump;
  integer         dump_fd;
  reg     [ 15:0] group_tag;
  reg     [ 15:0] group_words_per_cw;
  integer         group_words;
  integer         abort_left;
  reg     [ 15:0] abort_tag;
  integer         abort_codewords;
  reg             exp_free;
  reg             free_open;
  reg     [ 15:0] free_tag;
  reg     [ 15:0] free_words_per_cw;
  reg     [W-1:0] free_exp           [0:FREE_MAX-1];
  reg     [W-1:0] free_obs           [0:FREE_MAX-1];
  integer         free_exp_count;
  integer         free_obs_count;
  integer         free_ovf;
  integer         ovf_min;
  integer         out_only;

  // with OPTIONAL set, a third column holds flags: bit 0 for a beat the design may leave out,
  // bit 1 for a beat of a burst cut by a reset, of which any prefix is accepted, bit 2 for a
  // word on m_axis of a burst that may have lost input samples; a line of kind 7 opens the
  // next cut or free burst and carries its tag and its words per codeword
  task automatic fetch;
    begin
      exp_flags = 3'd0;
      exp_first = 1'b0;
      if (OPTIONAL != 0) begin
        count = $fscanf(fd, "%h %h %h\n", exp_kind, exp_data, exp_flags);
        while (count == 3 && exp_kind == KIND_GROUP) begin
          exp_first = 1'b1;
          group_tag = exp_data[15:0];
          group_words_per_cw = exp_data[31:16];
          group_words = 0;
          count = $fscanf(fd, "%h %h %h\n", exp_kind, exp_data, exp_flags);
        end
        have_exp = (count == 3);
      end else begin
        count = $fscanf(fd, "%h %h\n", exp_kind, exp_data);
        have_exp = (count == 2);
      end
      exp_optional = exp_flags[0];
      exp_cut = exp_flags[1];
      exp_free = have_exp && exp_flags[2];
      done = !have_exp && !free_open;
    end
  endtask

  // drop what is left of the current cut burst
  task automatic skip_group;
    begin
      fetch();
      while (have_exp && exp_cut && !exp_first) fetch();
    end
  endtask

  task automatic report(input string what);
    begin
      if (!reported) begin
        $display("ERROR %s: %s at beat %0d, %0t", NAME, what, beat_count, $time);
        $display("  expected kind %0d data %h", exp_kind, exp_data);
        $display("  observed kind %0d data %h", kind, data);
      end
      reported = 1'b1;
      error_count = error_count + 1;
    end
  endtask

  // a status word with ABORT set on m_axis, data being {tuser, tlast, tdata}
  function automatic is_abort(input reg [BEAT_W-1:0] beat);
    begin
      is_abort = (ABORT != 0) && beat[BEAT_W-1] && beat[20];
    end
  endfunction

  function automatic beat_is_status(input reg [BEAT_W-1:0] beat);
    begin
      beat_is_status = beat[BEAT_W-1];
    end
  endfunction

  // the record of a burst closed by the soft reset: tag, ABORT and the codewords sent so far
  task automatic check_abort_word;
    reg     [BEAT_W-1:0] beat;
    reg     [BEAT_W-1:0] expected;
    integer              words_per_cw;
    begin
      beat = data;
      if (abort_left == STATUS_WORDS) begin
        expected = {1'b1, abort_tag, 1'b0, beat[31:24], 8'h10, abort_tag};
        words_per_cw = group_words_per_cw == 0 ? 1 : group_words_per_cw;
        abort_codewords = beat[31:24];
        if (abort_codewords * words_per_cw > group_words + words_per_cw ||
            (abort_codewords + 1) * words_per_cw <= group_words - words_per_cw) begin
          $display("ERROR %s: ABORT record of tag %h counts %0d codewords after %0d words", NAME,
                   abort_tag, abort_codewords, group_words);
          error_count = error_count + 1;
        end
        $display("%s: ABORT record of tag %h after %0d words", NAME, abort_tag, group_words);
      end else begin
        expected = {1'b1, abort_tag, abort_left == 1, 32'd0};
      end
      if (beat !== expected) begin
        if (!reported) begin
          $display("ERROR %s: ABORT record word %0d of tag %h at beat %0d", NAME,
                   STATUS_WORDS - abort_left, abort_tag, beat_count);
          $display("  expected data %h", expected);
          $display("  observed data %h", beat);
        end
        reported = 1'b1;
        error_count = error_count + 1;
      end
      abort_left = abort_left - 1;
    end
  endtask

  // the words of a free burst are collected up to its last status word and judged on its
  // flags: a clean record must match the model, a late one carries no words and no OVF, and
  // one with OVF may carry any words
  task automatic open_free;
    begin
      free_exp_count = 0;
      free_obs_count = 0;
      free_open = 1'b1;
      free_tag = group_tag;
      free_words_per_cw = group_words_per_cw;
      while (have_exp && exp_free && (free_exp_count == 0 || !exp_first)) begin
        if (free_exp_count < FREE_MAX) free_exp[free_exp_count] = exp_data;
        free_exp_count = free_exp_count + 1;
        fetch();
      end
    end
  endtask

  task automatic close_free;
    reg     [BEAT_W-1:0] word0;
    reg                  same;
    integer              index;
    begin
      word0 = free_obs[free_obs_count-STATUS_WORDS];
      if (word0[STATUS_OVF]) begin
        free_ovf = free_ovf + 1;
        $display("%s: tag %h carries OVF after %0d words, status word 0 %h", NAME, free_tag,
                 free_obs_count, word0[31:0]);
        if (word0[STATUS_ABORT] || word0[STATUS_LATE] ||
            free_obs_count - STATUS_WORDS != word0[31:24] * free_words_per_cw) begin
          $display("ERROR %s: OVF record of tag %h, word 0 %h, after %0d data words", NAME,
                   free_tag, word0[31:0], free_obs_count - STATUS_WORDS);
          error_count = error_count + 1;
        end
      end else if (word0[STATUS_LATE]) begin
        $display("%s: tag %h is late", NAME, free_tag);
        if (free_obs_count != STATUS_WORDS) begin
          $display("ERROR %s: late tag %h sends %0d words", NAME, free_tag, free_obs_count);
          error_count = error_count + 1;
        end
      end else begin
        same = (free_obs_count == free_exp_count);
        for (index = 0; same && index < free_obs_count; index = index + 1) begin
          same = (free_obs[index] === free_exp[index]);
        end
        if (!same) begin
          $display("ERROR %s: tag %h without OVF or LATE differs from the model", NAME, free_tag);
          error_count = error_count + 1;
        end
      end
      free_open = 1'b0;
      done = !have_exp;
    end
  endtask

  task automatic collect_free;
    reg [BEAT_W-1:0] beat;
    begin
      beat = data;
      if (!free_open) open_free();
      if (ABORT == 0 || beat[BEAT_W-2:BEAT_W-17] !== free_tag || free_obs_count >= FREE_MAX) begin
        report("word outside the record of a free burst");
      end else begin
        free_obs[free_obs_count] = data;
        free_obs_count = free_obs_count + 1;
        if (beat_is_status(beat) && beat[32]) begin
          if (free_obs_count < STATUS_WORDS) report("short record of a free burst");
          else close_free();
        end
      end
    end
  endtask

  initial begin
    error_count        = 0;
    beat_count         = 0;
    reported           = 1'b0;
    have_exp           = 1'b0;
    done               = 1'b0;
    group_tag          = 16'd0;
    group_words        = 0;
    group_words_per_cw = 16'd0;
    abort_left         = 0;
    abort_tag          = 16'd0;
    free_open          = 1'b0;
    exp_free           = 1'b0;
    free_ovf           = 0;
    if (!$value$plusargs("ovf_min=%d", ovf_min)) ovf_min = 0;
    if (!$value$plusargs("out_only=%d", out_only)) out_only = 0;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    path = {dir, "/", NAME, ".txt"};
    fd   = $fopen(path, "r");
    if (!$value$plusargs("dump=%d", dump)) dump = 0;
    dump_fd = (dump != 0) ? $fopen({dir, "/", NAME, ".observed.txt"}, "w") : 0;
    if (out_only != 0 && ABORT == 0) begin
      // a case whose input overflows compares m_axis only
      if (fd != 0) $fclose(fd);
      fd   = 0;
      done = 1'b1;
    end else if (fd == 0) begin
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
      matched = 1'b0;
      if (abort_left > 0) begin
        check_abort_word();
        matched = 1'b1;
      end
      while (!matched) begin
        if (free_open || (have_exp && exp_free)) begin
          collect_free();
          matched = 1'b1;
        end else if (!have_exp) begin
          if (!reported) begin
            $display("ERROR %s: extra beat %0d at %0t, observed kind %0d data %h", NAME,
                     beat_count, $time, kind, data);
          end
          reported = 1'b1;
          error_count = error_count + 1;
          matched = 1'b1;
        end else if (exp_optional && kind !== exp_kind) begin
          // skip the optional beats that the design left out
          fetch();
        end else if (kind === exp_kind && data === exp_data) begin
          if (exp_cut && !beat_is_status(data)) group_words = group_words + 1;
          fetch();
          matched = 1'b1;
        end else if (exp_cut && is_abort(data) && data[15:0] === group_tag) begin
          abort_tag  = group_tag;
          abort_left = STATUS_WORDS;
          check_abort_word();
          skip_group();
          matched = 1'b1;
        end else if (exp_cut) begin
          skip_group();
        end else begin
          report("mismatch");
          fetch();
          matched = 1'b1;
        end
      end
      beat_count = beat_count + 1;
    end
  end

  assign errors = error_count;
  assign beats  = beat_count;

  // missing beats at the end of the test, where the rest of a cut burst is not missing
  always @(posedge check_end) begin
    while (have_exp && (exp_cut || exp_optional)) fetch();
    if (have_exp) begin
      $display("ERROR %s: missing beats from beat %0d on", NAME, beat_count);
      error_count = error_count + 1;
    end
    if (abort_left > 0) begin
      $display("ERROR %s: ABORT record of tag %h ends early", NAME, abort_tag);
      error_count = error_count + 1;
    end
    if (free_open) begin
      $display("ERROR %s: record of free tag %h ends early", NAME, free_tag);
      error_count = error_count + 1;
    end
    if (ABORT != 0 && fd != 0 && free_ovf < ovf_min) begin
      $display("ERROR %s: %0d bursts carry OVF, at least %0d expected", NAME, free_ovf, ovf_min);
      error_count = error_count + 1;
    end
  end

endmodule

// verilator lint_on BLKSEQ
