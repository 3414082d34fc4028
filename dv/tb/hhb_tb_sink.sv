`timescale 1ns / 1ps

// the draw and the stall count are updated at the edge that uses them
// verilator lint_off BLKSEQ

module hhb_tb_sink (
    input  wire clk,
    input  wire rst_n,
    input  wire soft_write,
    input  wire last_beat,
    output reg  tready
);

  integer ready_pct;
  integer stall_every;
  integer stall_len;
  integer stall_min;
  integer stall_end;
  integer hold_at;
  integer hold_for;
  integer seed;
  integer cycle;
  integer stall_left;
  integer draw;
  integer soft_release;
  integer soft_holds;
  integer releases;
  integer release_at;
  reg     soft_held;

  initial begin
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("stall_every=%d", stall_every)) stall_every = 0;
    if (!$value$plusargs("stall_len=%d", stall_len)) stall_len = 0;
    if (!$value$plusargs("stall_min=%d", stall_min)) stall_min = stall_len;
    if (!$value$plusargs("stall_end=%d", stall_end)) stall_end = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("hold_at=%d", hold_at)) hold_at = 0;
    if (!$value$plusargs("hold_for=%d", hold_for)) hold_for = 0;
    if (!$value$plusargs("soft_release=%d", soft_release)) soft_release = 0;
    if (!$value$plusargs("soft_holds=%d", soft_holds)) soft_holds = 1;
    releases   = 0;
    release_at = 0;
    soft_held  = soft_release > 0;
    draw       = $urandom(seed);
    cycle      = 0;
    stall_left = 0;
    tready     = 1'b0;
  end

  // random ready with periodic stalls and one long hold. With soft_release, ready is also held
  // from the start and after the last word of each record, and rises at the clock edge
  // soft_release cycles after the end of the access cycle of a write of CTRL.SOFT_RESET, for
  // soft_holds holds.
  always @(posedge clk) begin
    if (soft_held && soft_write === 1'b1) release_at = cycle + soft_release + 1;
    if (soft_release > 0 && !soft_held && last_beat === 1'b1 && releases < soft_holds) begin
      soft_held  = 1'b1;
      release_at = 0;
    end
    cycle = cycle + 1;
    if (soft_held && release_at > 0 && cycle >= release_at) begin
      soft_held = 1'b0;
      releases  = releases + 1;
    end
    if (stall_every > 0 && cycle % stall_every == 0 && (stall_end == 0 || cycle < stall_end)) begin
      stall_left = (stall_min < stall_len) ? stall_min + $urandom % (stall_len - stall_min + 1)
                                           : stall_len;
    end
    draw = $urandom % 100;
    if (rst_n !== 1'b1) begin
      tready <= 1'b0;
    end else if (soft_held || (cycle >= hold_at && cycle < hold_at + hold_for)) begin
      tready <= 1'b0;
    end else if (stall_left > 0) begin
      stall_left = stall_left - 1;
      tready <= 1'b0;
    end else begin
      tready <= (draw < ready_pct);
    end
  end

endmodule

// verilator lint_on BLKSEQ
