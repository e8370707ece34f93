// Top-level testbench models and checkers

/* verilator lint_off WIDTHEXPAND */  // testbench bookkeeping zero-extends where int, longint and bus fields meet
package mgd_tb_pkg;

  localparam int unsigned DATA_W = 512;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned MAX_FRAME_BYTES = 9212;
  localparam int unsigned COUNTER_BASE = 'h1000;

  // 100 Gb/s at 400 MHz; each frame also takes its FCS, preamble and minimum gap on the wire
  localparam real LINE_BYTES_PER_CYCLE = 31.25;
  localparam int unsigned PREAMBLE_BYTES = 8;
  localparam int unsigned LINE_OVERHEAD_BYTES = 24;

  // Updated on the falling edge, so it is stable wherever the rising edge is sampled
  longint tb_cycle;

  // Carry writes seen by the probe bound into the flow tracker, per slice, and the
  // continued packets among them that another slice scanned than the flow's previous one.
  // Of those on the same slice, probe_follows had no other flow's carry written by that
  // slice in between, and probe_returns had one.
  int probe_slice_writes[int];
  int probe_unknown_writes;
  int probe_continued;
  int probe_handovers;
  int probe_follows;
  int probe_returns;

  function automatic longint unsigned cycle_time_ns(longint cycle);
    return longint'(cycle) * 5 / 2;
  endfunction

  // The time input runs ahead of the cycle count by this much once a case has
  // skipped an idle period
  longint unsigned time_skipped_ns;

  function automatic longint unsigned time_at_cycle(longint cycle);
    return cycle_time_ns(cycle) + time_skipped_ns;
  endfunction

  `include "mgd_tb_packet.svh"
  `include "mgd_tb_mac.svh"
  `include "mgd_tb_axi.svh"

endpackage
/* verilator lint_on WIDTHEXPAND */
