// Routed aging sweep of the flow cache from unknown register state through reset
module tb_gate_flow_age;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic ready;
  logic in_valid;
  logic fill_valid;
  logic replay_valid;
  logic replay_loading;
  logic side_carry_read;
  logic side_range_read;
  logic writeback_free;
  tag_row_t age_row;
  logic [ENTRIES-1:0] dirty_q;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0] used_q;
  logic [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q;
  logic c1_valid;
  logic [ENTRY_W-1:0] c1_entry;
  logic late_valid;
  logic [ENTRY_W-1:0] late_entry;
  logic c1_write;
  logic [ENTRY_W-1:0] c1_write_entry;
  logic [ENTRY_W-1:0] age_entry_q;
  logic age_unmark;
  logic age_free;
  logic age_writeback;
  int errors;

  mgd_flow_age dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready),
      .in_valid       (in_valid),
      .fill_valid     (fill_valid),
      .replay_valid   (replay_valid),
      .replay_loading (replay_loading),
      .side_carry_read(side_carry_read),
      .side_range_read(side_range_read),
      .writeback_free (writeback_free),
      .age_row        (age_row),
      .dirty_q        (dirty_q),
      .pending_q      (pending_q),
      .used_q         (used_q),
      .in_flight_q    (in_flight_q),
      .c1_valid       (c1_valid),
      .c1_entry       (c1_entry),
      .late_valid     (late_valid),
      .late_entry     (late_entry),
      .c1_write       (c1_write),
      .c1_write_entry (c1_write_entry),
      .age_entry_q    (age_entry_q),
      .age_unmark     (age_unmark),
      .age_free       (age_free),
      .age_writeback  (age_writeback)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the three step strobes and the sweep's entry pointer.
  // The tag rows read their aging copy at that pointer on every cycle, so it
  // must be known from reset on.
  function automatic logic [ENTRY_W+2:0] control_outputs();
    return {age_unmark, age_free, age_writeback, age_entry_q};
  endfunction

  // The tag rows are cleared and every lane is idle. The entry flags are
  // reset registers of the cache and known, and the entries that C1 and the
  // late writes name are unknown.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    ready = 1'b1;
    in_valid = 1'b0;
    fill_valid = 1'b0;
    replay_valid = 1'b0;
    replay_loading = 1'b0;
    side_carry_read = 1'b0;
    side_range_read = 1'b0;
    writeback_free = 1'b1;
    age_row = '0;
    dirty_q = '0;
    pending_q = '0;
    used_q = '0;
    in_flight_q = '0;
    c1_valid = 1'b0;
    c1_entry = 'x;
    late_valid = 1'b0;
    late_entry = 'x;
    c1_write = 1'b0;
    c1_write_entry = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
