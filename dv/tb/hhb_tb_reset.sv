`timescale 1ns / 1ps

// the soft reset window is rebuilt from the APB write of CTRL.SOFT_RESET, never read from the design
// verilator lint_off BLKSEQ

module hhb_tb_reset #(
    parameter integer BUILD = 1
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           check_end,
    input  wire           apb_psel,
    input  wire           apb_penable,
    input  wire           apb_pwrite,
    input  wire    [11:0] apb_paddr,
    input  wire    [31:0] apb_pwdata,
    input  wire           apb_pready,
    input  wire           irq,
    input  wire           axis_tvalid,
    input  wire           axis_tready,
    input  wire           axis_tlast,
    input  wire    [16:0] axis_tuser,
    input  wire    [31:0] axis_tdata,
    input  wire           ctl_valid,
    input  wire           rsmp_job_ready,
    input  wire           rsmp_valid,
    input  wire           tim_ready,
    input  wire           tim_valid,
    input  wire           acq_ready,
    input  wire           acq_valid,
    input  wire           trk_ready,
    input  wire           trk_valid,
    input  wire           dil_ready,
    input  wire           dil_valid,
    input  wire           ldpc_ready,
    input  wire           ldpc_valid,
    output integer        errors
);

  localparam [11:0] CTRL_ADDR = 12'h004;
  localparam integer SOFT_RESET_CYCLES = 64;
  localparam integer SKID_WORDS = 2;
  localparam integer STATUS_ABORT = 20;
  localparam integer UNITS = 7;

  integer enabled;
  integer soft_left;
  integer aborts_allowed;
  integer words_after;
  integer index;
  reg clocked;
  reg reset_last;
  reg rst_n_last;
  reg held_beat;
  reg [49:0] held_data;
  reg in_status;
  reg burst_open;
  reg [15:0] open_tag;
  reg must_abort;
  reg [15:0] abort_tag;
  reg [31:0] unit_errors[0:UNITS-1];
  reg [UNITS-1:0] quiet_now;
  reg [UNITS-1:0] quiet_after;

  wire soft_active = soft_left > 0;
  wire reset_in = !rst_n || soft_active;
  wire [49:0] beat = {axis_tuser, axis_tlast, axis_tdata};
  wire ctrl_write = apb_psel && apb_penable && apb_pwrite && apb_pready &&
      apb_paddr == CTRL_ADDR && apb_pwdata[0];

  initial begin
    if (!$value$plusargs("reset_rules=%d", enabled)) enabled = 0;
    errors         = 0;
    soft_left      = 0;
    clocked        = 1'b0;
    reset_last     = 1'b0;
    rst_n_last     = 1'b0;
    held_beat      = 1'b0;
    held_data      = 50'd0;
    in_status      = 1'b0;
    burst_open     = 1'b0;
    open_tag       = 16'd0;
    must_abort     = 1'b0;
    abort_tag      = 16'd0;
    aborts_allowed = 0;
    words_after    = 0;
    for (index = 0; index < UNITS; index = index + 1) unit_errors[index] = 0;
  end

  function automatic string unit_name(input integer number);
    case (number)
      0: unit_name = "hhb_ctl";
      1: unit_name = "hhb_rsmp";
      2: unit_name = "hhb_tim";
      3: unit_name = "hhb_acq";
      4: unit_name = "hhb_trk";
      5: unit_name = "hhb_dil";
      default: unit_name = "hhb_ldpc";
    endcase
  endfunction

  task automatic fail(input string what);
    begin
      if (errors < 10) $display("ERROR reset: %s at %0t", what, $time);
      errors = errors + 1;
    end
  endtask

  // soft reset window, and the state of the previous cycle
  always @(posedge clk) begin
    clocked    <= 1'b1;
    reset_last <= reset_in;
    rst_n_last <= rst_n;
    held_beat  <= rst_n === 1'b1 && axis_tvalid === 1'b1 && axis_tready !== 1'b1;
    held_data  <= beat;
    if (rst_n !== 1'b1) begin
      soft_left      = 0;
      aborts_allowed = 0;
      in_status      = 1'b0;
      burst_open     = 1'b0;
      must_abort     = 1'b0;
    end else if (ctrl_write === 1'b1) begin
      // a burst whose words have begun on m_axis is due an ABORT record
      if (soft_left == 0) begin
        aborts_allowed = aborts_allowed + 1;
        if (burst_open && !in_status) begin
          must_abort  = 1'b1;
          abort_tag   = open_tag;
          words_after = 0;
        end
      end
      soft_left = SOFT_RESET_CYCLES;
    end else if (soft_left > 0) begin
      soft_left = soft_left - 1;
    end
  end

  // ports of every unit that must be low in reset, and in the cycle after it for hhb_dil and
  // hhb_rsmp, whose registers leave reset one cycle after the reset inputs. The valids of
  // every unit come from flops, so they are low from the second cycle of a reset.
  always @(*) begin
    quiet_now = {
      ldpc_ready | (ldpc_valid & reset_last),
      dil_ready | (dil_valid & reset_last),
      trk_ready | (trk_valid & reset_last),
      acq_ready | (acq_valid & reset_last),
      tim_ready | (tim_valid & reset_last),
      rsmp_valid & reset_last,
      1'b0
    };
    quiet_after = {1'b0, dil_ready | dil_valid, 3'b000, rsmp_valid, 1'b0};
    if (BUILD == 0) quiet_now[6] = 1'b0;
    // level 3 holds every unit to the rule of hhb_dil
    if (enabled > 2) quiet_after = quiet_now;
  end

  // outputs are unknown until the first clock edge of the reset at the start of the run
  always @(negedge clk) begin
    if (enabled != 0 && clocked) begin
      // top-level ports while rst_n is low and in the cycle after, m_axis_tvalid in the first
      // cycle of rst_n only at level 2, because the check in hhb_tb leaves that cycle out
      if (rst_n === 1'b0 && apb_pready !== 1'b0) fail("pready while rst_n is low");
      if (rst_n === 1'b0 && axis_tvalid !== 1'b0 && (rst_n_last === 1'b0 || enabled > 1)) begin
        fail($sformatf(
             "m_axis_tvalid while rst_n is low (%s cycle)",
             rst_n_last === 1'b0 ? "a later" : "the first"
             ));
      end
      if (rst_n === 1'b1 && rst_n_last === 1'b0 && axis_tvalid !== 1'b0) begin
        fail("m_axis_tvalid in the cycle after rst_n");
      end

      // irq is a register, so it may hold its old value in the first cycle of rst_n
      if (rst_n === 1'b0 && rst_n_last === 1'b0 && irq !== 1'b0) fail("irq while rst_n is low");
      if (rst_n === 1'b1 && rst_n_last === 1'b0 && irq !== 1'b0) begin
        fail("irq in the cycle after rst_n");
      end

      // internal ports of each unit, those of hhb_ctl being registers that rst_n clears
      if ((soft_active || (rst_n === 1'b0 && rst_n_last === 1'b0)) && ctl_valid !== 1'b0 &&
          unit_errors[0] == 0) begin
        fail("hhb_ctl offers a sample or a job in reset");
        unit_errors[0] = 1;
      end
      for (index = 0; index < UNITS; index = index + 1) begin
        if (reset_in && quiet_now[index] !== 1'b0 && unit_errors[index] == 0) begin
          fail({unit_name(index), " offers or takes a transfer in reset"});
          unit_errors[index] = 1;
        end
        if (!reset_in && reset_last && quiet_after[index] !== 1'b0 && unit_errors[index] == 0) begin
          fail({unit_name(index), " offers or takes a transfer in the cycle after reset"});
          unit_errors[index] = 1;
        end
      end
      if (reset_last && rsmp_job_ready !== 1'b0 && unit_errors[1] == 0) begin
        fail("s_job_ready of hhb_rsmp high from the second cycle of a reset to the cycle after it");
        unit_errors[1] = 1;
      end

      // an offered beat is held, soft reset or not
      if (held_beat && rst_n === 1'b1 && (axis_tvalid !== 1'b1 || beat !== held_data)) begin
        fail($sformatf("m_axis beat %h withdrawn or changed before it was accepted", held_data));
      end
    end
  end

  // ABORT records: at most one per soft reset and none after rst_n, and a burst whose words
  // have begun on m_axis is closed by one behind at most the words of the output register and skid
  always @(negedge clk) begin
    if (enabled != 0 && rst_n === 1'b1 && axis_tvalid === 1'b1 && axis_tready === 1'b1) begin
      if (must_abort) words_after = words_after + 1;
      if (axis_tuser[16] && !in_status) begin
        if (axis_tdata[STATUS_ABORT]) begin
          if (aborts_allowed == 0) begin
            fail($sformatf(
                 "ABORT record of tag %h without a soft reset to close it", axis_tuser[15:0]));
          end else begin
            aborts_allowed = aborts_allowed - 1;
          end
        end
        if (must_abort && (axis_tuser[15:0] !== abort_tag ||
                           (!axis_tdata[STATUS_ABORT] && words_after > SKID_WORDS))) begin
          fail($sformatf(
               "status of tag %h, ABORT of tag %h due after the soft reset",
               axis_tuser[15:0],
               abort_tag
               ));
        end
        must_abort = 1'b0;
      end else if (must_abort && (axis_tuser[15:0] !== abort_tag || words_after > SKID_WORDS)) begin
        fail($sformatf(
             "word of tag %h after the soft reset, ABORT of tag %h still due",
             axis_tuser[15:0],
             abort_tag
             ));
        must_abort = 1'b0;
      end
      in_status  = axis_tuser[16] && !axis_tlast;
      burst_open = !axis_tlast;
      open_tag   = axis_tuser[15:0];
    end
  end

  always @(posedge check_end) begin
    if (enabled != 0 && must_abort) fail($sformatf("no ABORT record closed tag %h", abort_tag));
  end

endmodule

// verilator lint_on BLKSEQ
