// Routed entry flags of the flow cache from unknown register state through reset
module tb_gate_flow_entries;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned FLAGS = 8;
  localparam int unsigned CONTROL_W = 3 + ENTRIES * (FLAGS + IN_FLIGHT_W) + FLOW_GEN_W;

  logic clk;
  logic rst_n;
  logic take;
  logic take_fresh;
  logic [ENTRY_W-1:0] take_entry;
  logic allocate;
  logic allocate_miss;
  logic late_valid_q;
  logic late_fresh_q;
  logic late_allocate_q;
  logic late_miss_q;
  logic [ENTRY_W-1:0] late_entry_q;
  logic [FLOW_GEN_W-1:0] late_generation_q;
  logic take_fill;
  logic fill_error;
  logic [ENTRY_W-1:0] fill_entry;
  flow_record_t fill_record;
  logic drain_done;
  logic [ENTRY_W-1:0] drain_entry;
  logic age_unmark;
  logic [ENTRY_W-1:0] age_entry;
  logic c1_update;
  logic restart;
  logic [ENTRY_W-1:0] c1_entry;
  logic c1_write_q;
  logic [ENTRY_W-1:0] c1_write_entry_q;
  logic notice_dec;
  logic [ENTRY_W-1:0] notice_entry;
  logic notice_last;
  logic [ENTRY_W-1:0] notice_last_entry;
  logic set_drop_flow;
  logic set_range;
  logic [ENTRY_W-1:0] set_entry;
  logic carry_write;
  logic [ENTRY_W-1:0] carry_write_entry;
  logic [ENTRY_W-1:0] range_read_entry;
  logic [ENTRY_W-1:0] completion_entry;
  logic completion_drop_flow;
  logic completion_range_valid;
  logic [FLOW_GEN_W-1:0] completion_generation;
  logic [ENTRIES-1:0] dirty_q;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q;
  logic [ENTRIES-1:0] drop_flow_q;
  logic [ENTRIES-1:0] range_valid_q;
  logic [ENTRIES-1:0] carry_ok_q;
  logic [ENTRIES-1:0][FLOW_GEN_W-1:0] generation_q;
  logic [ENTRIES-1:0] last_valid_q;
  logic [ENTRIES-1:0] untrusted_q;
  logic [ENTRIES-1:0] used_q;
  logic [FLOW_GEN_W-1:0] next_generation_q;
  int errors;

  mgd_flow_entries dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .take                  (take),
      .take_fresh            (take_fresh),
      .take_entry            (take_entry),
      .allocate              (allocate),
      .allocate_miss         (allocate_miss),
      .late_valid_q          (late_valid_q),
      .late_fresh_q          (late_fresh_q),
      .late_allocate_q       (late_allocate_q),
      .late_miss_q           (late_miss_q),
      .late_entry_q          (late_entry_q),
      .late_generation_q     (late_generation_q),
      .take_fill             (take_fill),
      .fill_error            (fill_error),
      .fill_entry            (fill_entry),
      .fill_record           (fill_record),
      .drain_done            (drain_done),
      .drain_entry           (drain_entry),
      .age_unmark            (age_unmark),
      .age_entry             (age_entry),
      .c1_update             (c1_update),
      .restart               (restart),
      .c1_entry              (c1_entry),
      .c1_write_q            (c1_write_q),
      .c1_write_entry_q      (c1_write_entry_q),
      .notice_dec            (notice_dec),
      .notice_entry          (notice_entry),
      .notice_last           (notice_last),
      .notice_last_entry     (notice_last_entry),
      .set_drop_flow         (set_drop_flow),
      .set_range             (set_range),
      .set_entry             (set_entry),
      .carry_write           (carry_write),
      .carry_write_entry     (carry_write_entry),
      .range_read_entry      (range_read_entry),
      .completion_entry      (completion_entry),
      .completion_drop_flow  (completion_drop_flow),
      .completion_range_valid(completion_range_valid),
      .completion_generation (completion_generation),
      .dirty_q               (dirty_q),
      .pending_q             (pending_q),
      .in_flight_q           (in_flight_q),
      .drop_flow_q           (drop_flow_q),
      .range_valid_q         (range_valid_q),
      .carry_ok_q            (carry_ok_q),
      .generation_q          (generation_q),
      .last_valid_q          (last_valid_q),
      .untrusted_q           (untrusted_q),
      .used_q                (used_q),
      .next_generation_q     (next_generation_q)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the three late-write strobes, every flag and in-flight
  // count of every entry, and the generation counter. The generations of
  // the entries have no reset and are written before an entry is used, and
  // the completion flags are read at the completion's entry number, which
  // is unknown here, so both are left out.
  function automatic logic [CONTROL_W-1:0] control_outputs();
    return {
      late_valid_q,
      late_allocate_q,
      c1_write_q,
      dirty_q,
      pending_q,
      in_flight_q,
      drop_flow_q,
      range_valid_q,
      carry_ok_q,
      last_valid_q,
      untrusted_q,
      used_q,
      next_generation_q
    };
  endfunction

  // No take, fill, drain, update or side write is offered, and every entry
  // number, record and qualifier beside them is unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    take = 1'b0;
    take_fresh = 1'bx;
    take_entry = 'x;
    allocate = 1'b0;
    allocate_miss = 1'bx;
    take_fill = 1'b0;
    fill_error = 1'bx;
    fill_entry = 'x;
    fill_record = 'x;
    drain_done = 1'b0;
    drain_entry = 'x;
    age_unmark = 1'b0;
    age_entry = 'x;
    c1_update = 1'b0;
    restart = 1'bx;
    c1_entry = 'x;
    notice_dec = 1'b0;
    notice_entry = 'x;
    notice_last = 1'b0;
    notice_last_entry = 'x;
    set_drop_flow = 1'b0;
    set_range = 1'b0;
    set_entry = 'x;
    carry_write = 1'b0;
    carry_write_entry = 'x;
    range_read_entry = 'x;
    completion_entry = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
