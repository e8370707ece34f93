// Routed C0 of the flow tracker's context cache from unknown register state
// through reset
module tb_gate_flow_c0;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic in_valid;
  flow_op_t in_op;
  index_result_t in_result;
  logic index_hold;
  logic index_hold_wait;
  logic overload_active;
  logic out_room;
  logic tag_valid_q;
  logic [FLOW_SET_W-1:0] tag_set_q;
  set_ways_t head_q;
  logic c1_valid_q;
  kind_e c1_kind_q;
  logic [ENTRY_W-1:0] c1_entry_q;
  logic c1_write_q;
  logic [ENTRY_W-1:0] c1_write_entry_q;
  logic [ENTRY_W-1:0] age_entry_q;
  tag_row_t age_row;
  logic age_writeback;
  logic busy_result;
  logic writeback_free;
  logic miss_free;
  logic [MISS_W-1:0] miss_free_index;
  logic [MISS_W-1:0] miss_of_record;
  logic park_fill_valid;
  logic [ENTRY_W-1:0] park_fill_entry;
  flow_record_t park_fill_record;
  logic park_free;
  logic replay_valid_q;
  parked_t replay_q;
  logic carry_read;
  logic [ENTRY_W-1:0] carry_read_entry;
  carry_t carry_read_data;
  logic carry_write;
  logic side_carry_write;
  logic [ENTRY_W-1:0] carry_write_entry;
  carry_t carry_write_data;
  logic range_read;
  logic [ENTRY_W-1:0] range_read_entry;
  flow_range_t range_read_data;
  logic set_range;
  logic side_range_write;
  logic [ENTRY_W-1:0] set_entry;
  flow_range_t set_range_data;
  logic l_write;
  logic [ENTRY_W-1:0] l_write_entry;
  flow_key_t l_write_key;
  flow_tcp_t l_write_tcp;
  logic [$bits(flow_key_t)+$bits(flow_tcp_t)-1:0] l_read_raw;
  logic [CARRY_W-1:0] victim_carry_raw;
  logic [$bits(flow_range_t)-1:0] victim_range_raw;
  decision_e decision;
  logic in_take;
  logic take_fill;
  logic take_replay;
  logic [ENTRY_W-1:0] lane_entry;
  logic eviction;
  logic set_full;
  logic [FLOW_RECORD_W-1:0] c0_record;
  logic [ENTRY_W-1:0] c0_hit_entry;
  logic [ENTRY_W-1:0] c0_victim_entry;
  index_write_t index_write;
  logic [3:0] displace_slot;
  logic [FLOW_RECORD_W-1:0] busy_query;
  logic miss_alloc;
  logic [FLOW_RECORD_W-1:0] miss_alloc_record;
  logic [ENTRY_W-1:0] miss_alloc_entry;
  logic writeback_reserve;
  logic [FLOW_RECORD_W-1:0] writeback_record;
  logic park_append;
  logic [MISS_W-1:0] park_append_miss;
  parked_t park_write_data;
  logic c1_valid_next;
  logic [ENTRY_W-1:0] c1_entry_next;
  logic [FLOW_SET_W-1:0] capture_set;
  kind_e index_kind;
  int errors;

  mgd_flow_c0 dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_op            (in_op),
      .in_result        (in_result),
      .index_hold       (index_hold),
      .index_hold_wait  (index_hold_wait),
      .overload_active  (overload_active),
      .out_room         (out_room),
      .tag_valid_q      (tag_valid_q),
      .tag_set_q        (tag_set_q),
      .head_q           (head_q),
      .c1_valid_q       (c1_valid_q),
      .c1_kind_q        (c1_kind_q),
      .c1_entry_q       (c1_entry_q),
      .c1_write_q       (c1_write_q),
      .c1_write_entry_q (c1_write_entry_q),
      .age_entry_q      (age_entry_q),
      .age_row          (age_row),
      .age_writeback    (age_writeback),
      .busy_result      (busy_result),
      .writeback_free   (writeback_free),
      .miss_free        (miss_free),
      .miss_free_index  (miss_free_index),
      .miss_of_record   (miss_of_record),
      .park_fill_valid  (park_fill_valid),
      .park_fill_entry  (park_fill_entry),
      .park_fill_record (park_fill_record),
      .park_free        (park_free),
      .replay_valid_q   (replay_valid_q),
      .replay_q         (replay_q),
      .carry_read       (carry_read),
      .carry_read_entry (carry_read_entry),
      .carry_read_data  (carry_read_data),
      .carry_write      (carry_write),
      .side_carry_write (side_carry_write),
      .carry_write_entry(carry_write_entry),
      .carry_write_data (carry_write_data),
      .range_read       (range_read),
      .range_read_entry (range_read_entry),
      .range_read_data  (range_read_data),
      .set_range        (set_range),
      .side_range_write (side_range_write),
      .set_entry        (set_entry),
      .set_range_data   (set_range_data),
      .l_write          (l_write),
      .l_write_entry    (l_write_entry),
      .l_write_key      (l_write_key),
      .l_write_tcp      (l_write_tcp),
      .l_read_raw       (l_read_raw),
      .victim_carry_raw (victim_carry_raw),
      .victim_range_raw (victim_range_raw),
      .decision         (decision),
      .in_take          (in_take),
      .take_fill        (take_fill),
      .take_replay      (take_replay),
      .lane_entry       (lane_entry),
      .eviction         (eviction),
      .set_full         (set_full),
      .c0_record        (c0_record),
      .c0_hit_entry     (c0_hit_entry),
      .c0_victim_entry  (c0_victim_entry),
      .index_write      (index_write),
      .displace_slot    (displace_slot),
      .busy_query       (busy_query),
      .miss_alloc       (miss_alloc),
      .miss_alloc_record(miss_alloc_record),
      .miss_alloc_entry (miss_alloc_entry),
      .writeback_reserve(writeback_reserve),
      .writeback_record (writeback_record),
      .park_append      (park_append),
      .park_append_miss (park_append_miss),
      .park_write_data  (park_write_data),
      .c1_valid_next    (c1_valid_next),
      .c1_entry_next    (c1_entry_next),
      .capture_set      (capture_set),
      .index_kind       (index_kind)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the decision, the lane takes and the strobes to the
  // miss table, the write-backs, the parking lists, the index and C1
  function automatic logic [16:0] control_outputs();
    return {decision, in_take, take_fill, take_replay, eviction, set_full, miss_alloc,
            writeback_reserve, park_append, c1_valid_next, index_write.row_valid,
            index_write.stash_valid, index_kind};
  endfunction

  // No op is at the head, no fill or replay waits, the side path is idle and
  // C1 is empty. The aging pointer and the tag stage's register of the
  // aging row are reset registers of the cache and known.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_op = 'x;
    in_result = 'x;
    index_hold = 1'b0;
    index_hold_wait = 1'b0;
    overload_active = 1'b0;
    out_room = 1'b1;
    tag_valid_q = 1'b0;
    tag_set_q = 'x;
    head_q = '0;
    c1_valid_q = 1'b0;
    c1_kind_q = KIND_PASS;
    c1_entry_q = 'x;
    c1_write_q = 1'b0;
    c1_write_entry_q = 'x;
    age_entry_q = '0;
    age_row = '0;
    age_writeback = 1'b0;
    busy_result = 1'b0;
    writeback_free = 1'b1;
    miss_free = 1'b1;
    miss_free_index = 'x;
    miss_of_record = 'x;
    park_fill_valid = 1'b0;
    park_fill_entry = 'x;
    park_fill_record = 'x;
    park_free = 1'b1;
    replay_valid_q = 1'b0;
    replay_q = 'x;
    carry_read = 1'b0;
    carry_read_entry = 'x;
    carry_write = 1'b0;
    side_carry_write = 1'b0;
    carry_write_entry = 'x;
    carry_write_data = 'x;
    range_read = 1'b0;
    range_read_entry = 'x;
    set_range = 1'b0;
    side_range_write = 1'b0;
    set_entry = 'x;
    set_range_data = 'x;
    l_write = 1'b0;
    l_write_entry = 'x;
    l_write_key = 'x;
    l_write_tcp = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
