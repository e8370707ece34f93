// Context cache of the flow tracker, 4-way set-associative over record
// numbers. Ops reach C0 from three lanes (fills with their first parked
// lookup, replays of the other joined lookups, then index results) and every
// tag, miss and ownership decision is made there, against the tag stage's
// register of the head op's set. C1 compares the key, applies the TCP case
// table and takes ownership. A lookup that can not proceed waits in front of
// C0 while fills, replays and the side path go on, so a set whose ways are
// all in flight always drains.
module mgd_flow_cache
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // last-seen times keep bits 43:20 only
    input  logic          [             63:0] time_ns,
    input  logic          [             31:0] flow_timeout,
    /* verilator lint_on UNUSEDSIGNAL */
    // Index results
    input  logic                              in_valid,
    input  flow_op_t                          in_op,
    input  index_result_t                     in_result,
    input  logic                              in_next_valid,
    input  logic          [   FLOW_SET_W-1:0] in_next_set,
    input  logic                              in_queued_valid,
    input  logic          [   FLOW_SET_W-1:0] in_queued_set,
    output logic                              in_take,
    output index_write_t                      index_write,
    output logic          [              3:0] displace_slot,
    // Miss table and write-backs
    input  logic                              miss_free,
    input  logic          [       MISS_W-1:0] miss_free_index,
    input  logic          [       MISS_W-1:0] miss_of_record,
    output logic                              miss_alloc,
    output logic          [FLOW_RECORD_W-1:0] miss_alloc_record,
    output logic          [      ENTRY_W-1:0] miss_alloc_entry,
    output logic                              miss_release,
    output logic          [       MISS_W-1:0] miss_release_index,
    input  logic                              fill_valid,
    input  logic                              fill_error,
    input  logic          [       MISS_W-1:0] fill_miss,
    input  logic          [      ENTRY_W-1:0] fill_entry,
    input  flow_record_t                      fill_record,
    output logic                              fill_take,
    input  logic                              writeback_free,
    output logic                              writeback_reserve,
    output logic          [FLOW_RECORD_W-1:0] writeback_record,
    output logic                              writeback_data_valid,
    output flow_record_t                      writeback_data,
    output logic          [FLOW_RECORD_W-1:0] busy_query,
    input  logic                              busy_result,
    // Finished lookups
    input  logic                              out_room,
    output logic                              out_push,
    output flow_desc_t                        out_desc,
    output logic                              rematch_push,
    output flow_op_t                          rematch_op,
    // Return slots: the hold of the next op and the state of C1
    input  logic                              index_hold,
    input  logic                              index_hold_wait,
    input  logic                              c1_held,
    output logic                              hold_take,
    output logic                              take_parked,
    output flow_op_t                          replay_op,
    output logic                              c1_valid_q,
    output kind_e                             c1_kind_q,
    output flow_op_t                          c1_op_q,
    output logic                              c1_mismatch,
    output logic                              c1_finish,
    // Record of a new flow that C0 did not install, back to the pool
    output logic                              pool_give_back,
    output logic          [FLOW_RECORD_W-1:0] pool_give_back_record,
    output logic                              packet_write,
    output logic          [       CELL_W-1:0] packet_write_index,
    output packet_entry_t                     packet_write_data,
    // Side path: release notices
    input  logic                              notice_dec,
    input  logic          [      ENTRY_W-1:0] notice_entry,
    input  pkt_id_t                           notice_id,
    // Side path: completions
    input  logic          [      ENTRY_W-1:0] completion_entry,
    output logic                              completion_drop_flow,
    output logic                              completion_range_valid,
    output logic          [   FLOW_GEN_W-1:0] completion_generation,
    input  logic                              range_read,
    input  logic                              side_range_read,
    input  logic          [      ENTRY_W-1:0] range_read_entry,
    output flow_range_t                       range_read_data,
    input  logic                              set_drop_flow,
    input  logic                              set_range,
    input  logic                              side_range_write,
    input  logic          [      ENTRY_W-1:0] set_entry,
    input  flow_range_t                       set_range_data,
    // Side path: carry
    input  logic          [FLOW_RECORD_W-1:0] carry_lookup_record,
    output logic                              carry_lookup_hit,
    output logic          [      ENTRY_W-1:0] carry_lookup_entry,
    input  logic                              carry_read,
    input  logic                              side_carry_read,
    input  logic          [      ENTRY_W-1:0] carry_read_entry,
    output carry_t                            carry_read_data,
    output logic                              carry_read_ok,
    input  logic                              carry_write,
    input  logic                              side_carry_write,
    input  logic          [      ENTRY_W-1:0] carry_write_entry,
    input  carry_t                            carry_write_data,
    // Tag reads of the carry lookup and the table sweep, a cycle ahead
    input  logic                              carry_lookahead_valid,
    input  logic          [   FLOW_SET_W-1:0] carry_lookahead_set,
    input  logic                              sweep_query_valid,
    input  logic          [FLOW_RECORD_W-1:0] sweep_query,
    output logic                              sweep_cached,
    // Overload policy at the tracker's head
    input  logic                              overload_active,
    input  logic                              fail_closed,
    // Tag rows cleared after reset
    output logic                              ready,
    // Counter pulses
    output logic          [     COUNTERS-1:0] count_pulse
);

  // Entry state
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
  logic late_valid_q;
  logic late_fresh_q;
  logic late_allocate_q;
  logic late_miss_q;
  logic [ENTRY_W-1:0] late_entry_q;
  logic c1_write_q;
  logic [ENTRY_W-1:0] c1_write_entry_q;
  logic [FLOW_GEN_W-1:0] late_generation_q;

  // C1 state
  logic [ENTRY_W-1:0] c1_entry_q;
  logic c1_update;
  logic c1_give_up;
  logic restart;
  logic notice_last;
  logic [ENTRY_W-1:0] notice_last_entry_q;
  logic [COUNTERS-1:0] c1_count;

  // Tag stage and aging sweep
  logic tag_valid_q;
  logic [FLOW_SET_W-1:0] tag_set_q;
  set_ways_t head_q;
  tag_row_t age_row;
  logic [ENTRY_W-1:0] age_entry_q;
  logic age_unmark;
  logic age_free;
  logic age_writeback;

  // Parking
  logic park_fill_valid;
  logic park_fill_error;
  logic [ENTRY_W-1:0] park_fill_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // padding bits
  flow_record_t park_fill_record;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // its entry is the fill's own
  parked_t park_fill_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic park_append;
  logic [MISS_W-1:0] park_append_miss;
  parked_t park_write_data;
  logic park_free;
  logic replay_valid_q;
  logic replay_loading_q;
  parked_t replay_q;
  logic drain_done;
  logic [MISS_W-1:0] drain_miss;
  logic [ENTRY_W-1:0] drain_entry;
  logic take_fill;
  logic take_replay;
  logic [ENTRY_W-1:0] lane_entry;
  logic eviction;

  // C0 and the context arrays
  decision_e decision;
  logic set_full;
  logic [FLOW_RECORD_W-1:0] c0_record;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  logic [ENTRY_W-1:0] c0_hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRY_W-1:0] c0_victim_entry;
  logic [$bits(flow_key_t)+$bits(flow_tcp_t)-1:0] l_read_raw;
  logic l_write;
  logic [ENTRY_W-1:0] l_write_entry;
  flow_key_t l_write_key;
  flow_tcp_t l_write_tcp;
  logic [CARRY_W-1:0] victim_carry_raw;
  logic [$bits(flow_range_t)-1:0] victim_range_raw;
  logic c1_valid_next;
  logic [ENTRY_W-1:0] c1_entry_next;
  logic [FLOW_SET_W-1:0] capture_set;
  kind_e index_kind;

  mgd_flow_c0 u_c0 (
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

  // Tag rows and tag stage
  logic [FLOW_SET_W-1:0] stay_set;
  logic head_needs_row;
  logic c0_allocate;
  logic c0_allocate_miss;
  logic c0_take;
  logic c0_fresh;
  logic c0_install;
  logic side_flag;

  // The head op's set if it stays, for a displacement the set of the entry
  // at the rotating position. An untracked op has no index result, so its
  // set is zero to keep the tag stage's compare known.
  assign stay_set = !in_op.tracked ? '0 :
      (!in_result.found && in_result.place == PLACE_DISPLACE) ? (
      displace_slot[3] ? in_result.right[displace_slot[2:0]].record[FLOW_SET_W-1:0] :
      in_result.left[displace_slot[2:0]].record[FLOW_SET_W-1:0]) :
      in_result.record[FLOW_SET_W-1:0];
  assign head_needs_row = in_valid && in_op.tracked &&
      (in_result.found || in_result.place != PLACE_NONE);
  assign c0_allocate = in_take && (decision == ACT_MISS || decision == ACT_INSTALL);
  assign c0_allocate_miss = decision == ACT_MISS;
  assign c0_take = in_take &&
      (decision == ACT_MISS || decision == ACT_INSTALL || decision == ACT_TAKEOVER);
  assign c0_fresh = decision == ACT_INSTALL || decision == ACT_TAKEOVER;
  assign c0_install = c0_take && c0_fresh;
  assign side_flag = set_drop_flow || set_range;

  mgd_flow_tags u_tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (ready),
      .in_valid           (in_valid),
      .head_needs_row     (head_needs_row),
      .stay_set           (stay_set),
      .in_next_valid      (in_next_valid),
      .in_next_set        (in_next_set),
      .in_queued_valid    (in_queued_valid),
      .in_queued_set      (in_queued_set),
      .in_take            (in_take),
      .tag_valid_q        (tag_valid_q),
      .tag_set_q          (tag_set_q),
      .head_q             (head_q),
      .allocate           (c0_allocate),
      .allocate_miss      (c0_allocate_miss),
      .allocate_entry     (c0_victim_entry),
      .allocate_tag       (c0_record[FLOW_RECORD_W-1:FLOW_SET_W]),
      .install            (c0_install),
      .install_entry      (lane_entry),
      .take_fill          (take_fill),
      .fill_entry         (park_fill_entry),
      .drain_done         (drain_done),
      .drain_entry        (drain_entry),
      .c1_write           (c1_write_q),
      .c1_write_entry     (c1_write_entry_q),
      .notice_dec         (notice_dec),
      .notice_entry       (notice_entry),
      .set_flag           (side_flag),
      .set_entry          (set_entry),
      .carry_write        (carry_write),
      .carry_write_entry  (carry_write_entry),
      .late_valid         (late_valid_q),
      .late_fresh         (late_fresh_q),
      .late_allocate      (late_allocate_q),
      .late_miss          (late_miss_q),
      .late_entry         (late_entry_q),
      .dirty_q            (dirty_q),
      .pending_q          (pending_q),
      .carry_ok_q         (carry_ok_q),
      .in_flight_q        (in_flight_q),
      .age_entry          (age_entry_q),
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

  // Entry state
  mgd_flow_entries u_entries (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .take                  (c0_take),
      .take_fresh            (c0_fresh),
      .take_entry            (lane_entry),
      .allocate              (c0_allocate),
      .allocate_miss         (c0_allocate_miss),
      .late_valid_q          (late_valid_q),
      .late_fresh_q          (late_fresh_q),
      .late_allocate_q       (late_allocate_q),
      .late_miss_q           (late_miss_q),
      .late_entry_q          (late_entry_q),
      .late_generation_q     (late_generation_q),
      .take_fill             (take_fill),
      .fill_error            (park_fill_error),
      .fill_entry            (park_fill_entry),
      .fill_record           (park_fill_record),
      .drain_done            (drain_done),
      .drain_entry           (drain_entry),
      .age_unmark            (age_unmark),
      .age_entry             (age_entry_q),
      .c1_update             (c1_update),
      .restart               (restart),
      .c1_entry              (c1_entry_q),
      .c1_write_q            (c1_write_q),
      .c1_write_entry_q      (c1_write_entry_q),
      .notice_dec            (notice_dec),
      .notice_entry          (notice_entry),
      .notice_last           (notice_last),
      .notice_last_entry     (notice_last_entry_q),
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

  // Aging sweep
  mgd_flow_age u_age (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready),
      .in_valid       (in_valid),
      .fill_valid     (park_fill_valid),
      .replay_valid   (replay_valid_q),
      .replay_loading (replay_loading_q),
      .side_carry_read(side_carry_read),
      .side_range_read(side_range_read),
      .writeback_free (writeback_free),
      .age_row        (age_row),
      .dirty_q        (dirty_q),
      .pending_q      (pending_q),
      .used_q         (used_q),
      .in_flight_q    (in_flight_q),
      .c1_valid       (c1_valid_q),
      .c1_entry       (c1_entry_q),
      .late_valid     (late_valid_q),
      .late_entry     (late_entry_q),
      .c1_write       (c1_write_q),
      .c1_write_entry (c1_write_entry_q),
      .age_entry_q    (age_entry_q),
      .age_unmark     (age_unmark),
      .age_free       (age_free),
      .age_writeback  (age_writeback)
  );

  // Parking and drain
  mgd_flow_park u_park (
      .clk             (clk),
      .rst_n           (rst_n),
      .park_append     (park_append),
      .park_append_miss(park_append_miss),
      .park_write_data (park_write_data),
      .park_free       (park_free),
      .dram_fill_valid (fill_valid),
      .dram_fill_error (fill_error),
      .dram_fill_miss  (fill_miss),
      .dram_fill_entry (fill_entry),
      .dram_fill_record(fill_record),
      .dram_fill_take  (fill_take),
      .fill_valid      (park_fill_valid),
      .fill_error      (park_fill_error),
      .fill_entry      (park_fill_entry),
      .fill_record     (park_fill_record),
      .fill_first      (park_fill_first),
      .take_fill       (take_fill),
      .take_replay     (take_replay),
      .replay_valid_q  (replay_valid_q),
      .replay_loading_q(replay_loading_q),
      .replay_q        (replay_q),
      .drain_done      (drain_done),
      .drain_miss      (drain_miss),
      .drain_entry     (drain_entry)
  );

  assign miss_release = drain_done;
  assign miss_release_index = drain_miss;

  // Return slots. A fill's first lookup counts as a replay.
  logic [FLOW_RECORD_W-1:0] replay_record;

  assign replay_op = take_fill ? park_fill_first.op : replay_q.op;
  assign replay_record = take_fill ? park_fill_first.record : replay_q.record;
  assign take_parked = take_fill || take_replay;
  assign hold_take = in_take && decision == ACT_HOLD;
  assign pool_give_back = in_take && in_op.tracked && !in_result.found &&
      (in_result.place == PLACE_ROW || in_result.place == PLACE_STASH) && decision != ACT_INSTALL;
  assign pool_give_back_record = in_result.record;

  // C1
  logic c0_shed;
  logic c1_writeback;

  assign c0_shed = decision == ACT_SHED;
  assign c1_writeback = eviction || age_writeback;

  mgd_flow_c1 u_c1 (
      .clk                 (clk),
      .rst_n               (rst_n),
      .time_ns             (time_ns),
      .flow_timeout        (flow_timeout),
      .take_fill           (take_fill),
      .take_replay         (take_replay),
      .fill_error          (park_fill_error),
      .fill_record         (park_fill_record),
      .replay_op           (replay_op),
      .replay_record       (replay_record),
      .index_kind          (index_kind),
      .index_shed          (c0_shed),
      .fail_closed         (fail_closed),
      .in_op               (in_op),
      .c0_record           (c0_record),
      .c1_valid_next       (c1_valid_next),
      .c1_entry_next       (c1_entry_next),
      .capture_set         (capture_set),
      .writeback           (c1_writeback),
      .generation_q        (generation_q),
      .carry_ok_q          (carry_ok_q),
      .range_valid_q       (range_valid_q),
      .drop_flow_q         (drop_flow_q),
      .in_flight_q         (in_flight_q),
      .last_valid_q        (last_valid_q),
      .untrusted_q         (untrusted_q),
      .next_generation_q   (next_generation_q),
      .late_valid_q        (late_valid_q),
      .late_fresh_q        (late_fresh_q),
      .late_entry_q        (late_entry_q),
      .late_generation_q   (late_generation_q),
      .c1_write_q          (c1_write_q),
      .c1_write_entry_q    (c1_write_entry_q),
      .l_read_raw          (l_read_raw),
      .range_read_data     (flow_range_t'(victim_range_raw)),
      .carry_read_data     (carry_t'(victim_carry_raw)),
      .l_write             (l_write),
      .l_write_entry       (l_write_entry),
      .l_write_key         (l_write_key),
      .l_write_tcp         (l_write_tcp),
      .writeback_data_valid(writeback_data_valid),
      .writeback_data      (writeback_data),
      .notice_dec          (notice_dec),
      .notice_entry        (notice_entry),
      .notice_id           (notice_id),
      .notice_last         (notice_last),
      .notice_last_entry_q (notice_last_entry_q),
      .c1_held             (c1_held),
      .c1_valid_q          (c1_valid_q),
      .c1_kind_q           (c1_kind_q),
      .c1_op_q             (c1_op_q),
      .c1_entry_q          (c1_entry_q),
      .c1_update           (c1_update),
      .c1_mismatch         (c1_mismatch),
      .c1_give_up          (c1_give_up),
      .c1_finish           (c1_finish),
      .restart             (restart),
      .out_push            (out_push),
      .out_desc            (out_desc),
      .rematch_push        (rematch_push),
      .rematch_op          (rematch_op),
      .packet_write        (packet_write),
      .packet_write_index  (packet_write_index),
      .packet_write_data   (packet_write_data),
      .count_pulse         (c1_count)
  );

  // A packet given up in C1 is counted as a collision in a cycle when C0
  // counts none, because the counter takes one pulse per cycle
  logic c0_collision;
  logic [3:0] collisions_owed_q;

  assign c0_collision = in_take && ((decision == ACT_INSTALL || decision == ACT_TAKEOVER) &&
      in_result.place == PLACE_DISPLACE || decision == ACT_PASS && in_op.tracked);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collisions_owed_q <= '0;
    end else begin
      collisions_owed_q <= collisions_owed_q + 4'(c1_give_up) -
          4'(!c0_collision && collisions_owed_q != 0);
    end
  end

  // Counters
  logic set_full_counted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_full_counted_q <= 1'b0;
    end else if (in_take) begin
      set_full_counted_q <= 1'b0;
    end else if (set_full && !take_fill && !take_replay) begin
      set_full_counted_q <= 1'b1;
    end
  end

  always_comb begin
    count_pulse = c1_count;
    count_pulse[CNT_FLOW_MISSES] = miss_alloc;
    count_pulse[CNT_FLOW_JOINS] = in_take && decision == ACT_JOIN;
    count_pulse[CNT_FLOW_NEW] = in_take && (decision == ACT_INSTALL || decision == ACT_TAKEOVER);
    count_pulse[CNT_FLOW_STASHED] = in_take && decision == ACT_INSTALL &&
        in_result.place == PLACE_STASH;
    count_pulse[CNT_FLOW_COLLISION] = c0_collision || collisions_owed_q != 0;
    count_pulse[CNT_FLOW_SET_FULL] = set_full && !set_full_counted_q && !take_fill && !take_replay;
    count_pulse[CNT_FLOW_WRITEBACKS] = eviction || age_writeback;
    count_pulse[CNT_FLOW_AGED] = age_free;
    // Counted as the record leaves the DRAM side, in the cycle the tracker
    // tells a stale record from a read error
    count_pulse[CNT_FLOW_READ_ERRORS] = fill_take && fill_error;
  end

endmodule

