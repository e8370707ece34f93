// Bound checker of mgd_flow_cache: ownership of context entries and rejects
module mgd_flow_cache_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     evict,
    input logic                                     takeover,
    input logic      [ENTRY_W-1:0]                  victim_entry,
    input logic      [ENTRY_W-1:0]                  hit_entry,
    input set_ways_t                                head_q,
    input tag_row_t                                 age_row,
    input logic      [ENTRIES-1:0]                  pending_q,
    input logic      [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    input logic                                     c1_owns,
    input logic      [ENTRY_W-1:0]                  c1_entry,
    input logic                                     c1_write,
    input logic      [ENTRY_W-1:0]                  c1_write_entry,
    input logic                                     take_fill,
    input logic      [ENTRY_W-1:0]                  fill_entry,
    input logic      [ENTRY_W-1:0]                  fill_first_entry,
    input logic                                     rematch_push,
    input logic                                     held,
    input logic      [        1:0]                  rematch_reject_count,
    input logic      [        1:0]                  reject_count,
    input logic                                     age_free,
    input logic      [ENTRY_W-1:0]                  age_entry,
    input logic                                     mismatch,
    input logic                                     out_push,
    input logic                                     out_tracked,
    input logic                                     out_overload,
    input logic                                     overload_active,
    input logic                                     miss_alloc,
    input logic                                     more_candidates,
    input logic                                     new_flow,
    input logic                                     c1_takes_set,
    input logic                                     tag_set_is_c0
);

  // An entry with packets in flight or an open miss is never given away. The
  // in-flight flops take C1's count a cycle late, so the entry of the op in
  // C1 and of the write behind it count as owned.
  function automatic logic owned(input logic [ENTRY_W-1:0] entry);
    return in_flight_q[entry] != 0 || (c1_owns && c1_entry == entry) ||
        (c1_write && c1_write_entry == entry);
  endfunction

  a_no_evict_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict && head_q.valid[victim_entry[1:0]] |-> !owned(victim_entry) &&
      !pending_q[victim_entry]);
  a_age_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_free |-> age_row[age_entry[1:0]].valid && !owned(age_entry) && !pending_q[age_entry]);
  a_takeover_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      takeover |-> !owned(hit_entry) && !pending_q[hit_entry]);

  // C1 captures the generations and flags of a hit or an install by the tag
  // stage's set, which must be the set of the op's record
  a_capture_set :
  assert property (@(posedge clk) disable iff (!rst_n) c1_takes_set |-> tag_set_is_c0);

  // A fill enters C0 with the first lookup parked on its own entry
  a_fill_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_fill |-> fill_first_entry == fill_entry);

  // While overloaded no new flow takes a way and a miss is opened only on a
  // candidate with more behind it, and a packet that leaves with the
  // overload fate is untracked
  a_overload_no_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      overload_active |-> (!miss_alloc || more_candidates) && !new_flow);
  a_overload_untracked :
  assert property (@(posedge clk) disable iff (!rst_n) out_push && out_overload |-> !out_tracked);

  // Candidates rejected per packet, and a packet out of rejects passes untracked
  a_rejects :
  assert property (@(posedge clk) disable iff (!rst_n)
      rematch_push && !held |-> reject_count < 2'(REJECTS));
  // A lookup held behind an earlier one of its rows rejects nothing and
  // never updates its flow
  a_held_rejects_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      held |-> rematch_push && rematch_reject_count == reject_count && !out_push);
  a_rejects_used_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      mismatch && reject_count == 2'(REJECTS) |-> !rematch_push && out_push && !out_tracked);

  // Test plan cover points
  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) evict);
  c_false_match_return :
  cover property (@(posedge clk) disable iff (!rst_n) rematch_push);
  c_overload_shed :
  cover property (@(posedge clk) disable iff (!rst_n) out_push && out_overload);

endmodule

bind mgd_flow_cache mgd_flow_cache_chk u_flow_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .evict(in_take && (decision == ACT_MISS || decision == ACT_INSTALL)),
    .takeover(in_take && decision == ACT_TAKEOVER),
    .victim_entry(c0_victim_entry),
    .hit_entry(c0_hit_entry),
    .head_q(head_q),
    .age_row(age_row),
    .pending_q(pending_q),
    .in_flight_q(in_flight_q),
    .c1_owns(c1_valid_q && (c1_kind_q == KIND_HIT || c1_kind_q == KIND_INSTALL)),
    .c1_entry(c1_entry_q),
    .c1_write(c1_write_q),
    .c1_write_entry(c1_write_entry_q),
    .take_fill(take_fill),
    .fill_entry(park_fill_entry),
    .fill_first_entry(park_fill_first.entry),
    .rematch_push(rematch_push),
    .held(c1_held),
    .rematch_reject_count(rematch_op.reject_count),
    .reject_count(c1_op_q.reject_count),
    .age_free(age_free),
    .age_entry(age_entry_q),
    .mismatch(c1_mismatch),
    .out_push(out_push),
    .out_tracked(out_desc.tracked),
    .out_overload(out_desc.overload),
    .overload_active(overload_active),
    .miss_alloc(miss_alloc),
    .more_candidates(in_result.more),
    .new_flow(in_take && (decision == ACT_INSTALL || decision == ACT_TAKEOVER)),
    .c1_takes_set(in_take && decision inside {ACT_HIT, ACT_INSTALL, ACT_TAKEOVER}),
    .tag_set_is_c0(tag_set_q == c0_record[FLOW_SET_W-1:0])
);
