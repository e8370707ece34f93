// Routed tag stage of the flow cache from unknown register state through reset
module tb_gate_flow_tags;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic ready;
  logic in_valid;
  logic head_needs_row;
  logic [FLOW_SET_W-1:0] stay_set;
  logic in_next_valid;
  logic [FLOW_SET_W-1:0] in_next_set;
  logic in_take;
  logic tag_valid_q;
  logic [FLOW_SET_W-1:0] tag_set_q;
  set_ways_t head_q;
  logic allocate;
  logic allocate_miss;
  logic [ENTRY_W-1:0] allocate_entry;
  logic [TAG_W-1:0] allocate_tag;
  logic install;
  logic [ENTRY_W-1:0] install_entry;
  logic take_fill;
  logic [ENTRY_W-1:0] fill_entry;
  logic drain_done;
  logic [ENTRY_W-1:0] drain_entry;
  logic c1_write;
  logic [ENTRY_W-1:0] c1_write_entry;
  logic notice_dec;
  logic [ENTRY_W-1:0] notice_entry;
  logic set_flag;
  logic [ENTRY_W-1:0] set_entry;
  logic carry_write;
  logic [ENTRY_W-1:0] carry_write_entry;
  logic late_valid;
  logic late_fresh;
  logic late_allocate;
  logic late_miss;
  logic [ENTRY_W-1:0] late_entry;
  logic [ENTRIES-1:0] dirty_q;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0] carry_ok_q;
  logic [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q;
  logic [ENTRY_W-1:0] age_entry;
  logic age_free;
  tag_row_t age_row;
  logic carry_lookahead_valid;
  logic [FLOW_SET_W-1:0] carry_lookahead_set;
  logic [FLOW_RECORD_W-1:0] carry_lookup_record;
  logic carry_lookup_hit;
  logic [ENTRY_W-1:0] carry_lookup_entry;
  logic carry_read_ok;
  logic sweep_query_valid;
  logic [FLOW_RECORD_W-1:0] sweep_query;
  logic sweep_cached;
  int errors;

  mgd_flow_tags dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (ready),
      .in_valid           (in_valid),
      .head_needs_row     (head_needs_row),
      .stay_set           (stay_set),
      .in_next_valid      (in_next_valid),
      .in_next_set        (in_next_set),
      .in_take            (in_take),
      .tag_valid_q        (tag_valid_q),
      .tag_set_q          (tag_set_q),
      .head_q             (head_q),
      .allocate           (allocate),
      .allocate_miss      (allocate_miss),
      .allocate_entry     (allocate_entry),
      .allocate_tag       (allocate_tag),
      .install            (install),
      .install_entry      (install_entry),
      .take_fill          (take_fill),
      .fill_entry         (fill_entry),
      .drain_done         (drain_done),
      .drain_entry        (drain_entry),
      .c1_write           (c1_write),
      .c1_write_entry     (c1_write_entry),
      .notice_dec         (notice_dec),
      .notice_entry       (notice_entry),
      .set_flag           (set_flag),
      .set_entry          (set_entry),
      .carry_write        (carry_write),
      .carry_write_entry  (carry_write_entry),
      .late_valid         (late_valid),
      .late_fresh         (late_fresh),
      .late_allocate      (late_allocate),
      .late_miss          (late_miss),
      .late_entry         (late_entry),
      .dirty_q            (dirty_q),
      .pending_q          (pending_q),
      .carry_ok_q         (carry_ok_q),
      .in_flight_q        (in_flight_q),
      .age_entry          (age_entry),
      .age_free           (age_free),
      .age_row            (age_row),
      .carry_lookahead_valid(carry_lookahead_valid),
      .carry_lookahead_set(carry_lookahead_set),
      .carry_lookup_record(carry_lookup_record),
      .carry_lookup_hit   (carry_lookup_hit),
      .carry_lookup_entry (carry_lookup_entry),
      .carry_read_ok      (carry_read_ok),
      .sweep_query_valid  (sweep_query_valid),
      .sweep_query        (sweep_query),
      .sweep_cached       (sweep_cached)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the row clear flag and the head row's valid flag. The
  // carry and sweep answers are left out. They compare an unknown record
  // with tag rows that are cleared one set a cycle after reset, and the side
  // path and the sweep read them only while a request of theirs is open.
  function automatic logic [1:0] control_outputs();
    return {ready, tag_valid_q};
  endfunction

  // No op, allocation or update is offered. The entry flags and the aging
  // pointer are reset registers of the cache and known, and every entry
  // number and record is unknown.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    head_needs_row = 1'b0;
    stay_set = 'x;
    in_next_valid = 1'b0;
    in_next_set = 'x;
    in_take = 1'b0;
    allocate = 1'b0;
    allocate_miss = 1'bx;
    allocate_entry = 'x;
    allocate_tag = 'x;
    install = 1'b0;
    install_entry = 'x;
    take_fill = 1'b0;
    fill_entry = 'x;
    drain_done = 1'b0;
    drain_entry = 'x;
    c1_write = 1'b0;
    c1_write_entry = 'x;
    notice_dec = 1'b0;
    notice_entry = 'x;
    set_flag = 1'b0;
    set_entry = 'x;
    carry_write = 1'b0;
    carry_write_entry = 'x;
    late_valid = 1'b0;
    late_fresh = 1'bx;
    late_allocate = 1'b0;
    late_miss = 1'bx;
    late_entry = 'x;
    dirty_q = '0;
    pending_q = '0;
    carry_ok_q = '0;
    in_flight_q = '0;
    age_entry = '0;
    age_free = 1'b0;
    carry_lookahead_valid = 1'b0;
    carry_lookahead_set = 'x;
    carry_lookup_record = 'x;
    sweep_query_valid = 1'b0;
    sweep_query = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
