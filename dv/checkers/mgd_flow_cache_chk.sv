// Bound checker of mgd_flow_cache: ownership of context entries
module mgd_flow_cache_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       evict,
    input logic                                       takeover,
    input logic     [   ENTRY_W-1:0]                  victim_entry,
    input logic     [   ENTRY_W-1:0]                  hit_entry,
    input logic                                       ready,
    input logic                                       tag_write,
    input logic     [FLOW_SET_W-1:0]                  tag_write_set,
    input tag_row_t                                   tag_write_row,
    input logic     [   ENTRIES-1:0]                  pending_q,
    input logic     [   ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    input logic                                       notice_dec,
    input logic     [   ENTRY_W-1:0]                  notice_entry,
    input logic                                       c1_update,
    input logic     [   ENTRY_W-1:0]                  c1_entry,
    input logic                                       rematch_push,
    input logic                                       held,
    input logic     [           1:0]                  rematch_reject_count,
    input logic     [           1:0]                  reject_count,
    input logic                                       age_free,
    input logic     [   ENTRY_W-1:0]                  age_entry,
    input logic                                       mismatch,
    input logic                                       out_push,
    input logic                                       out_tracked,
    input logic                                       tag_ready,
    input logic     [FLOW_SET_W-1:0]                  tag_set,
    input logic     [ FLOW_WAYS-1:0]                  way_valid,
    input logic     [ FLOW_WAYS-1:0]                  way_dirty,
    input logic     [ FLOW_WAYS-1:0]                  way_pending,
    input logic     [ FLOW_WAYS-1:0][      TAG_W-1:0] way_tag,
    input logic     [ FLOW_WAYS-1:0]                  way_idle,
    input logic     [   ENTRIES-1:0]                  dirty_q
);

  // Valid bits and tags as the tag rows hold them, from their write port
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0][TAG_W-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (tag_write) begin
      for (int unsigned way = 0; way < FLOW_WAYS; way++) begin
        valid_q[{tag_write_set, 2'(way)}] <= tag_write_row[way].valid;
        tag_q[{tag_write_set, 2'(way)}]   <= tag_write_row[way].tag;
      end
    end
  end

  // Lookups start only after every row is written invalid, with no miss
  // open and nothing in flight
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready;
    end
  end

  a_cleared_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready && !ready_q |-> valid_q == '0 && pending_q == '0);
  a_no_write_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ready |-> tag_write_row == '0 && !evict && !takeover);

  // An entry with packets in flight or an open miss is never given away
  a_no_evict_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict && valid_q[victim_entry] |-> in_flight_q[victim_entry] == 0 &&
      !pending_q[victim_entry]);
  a_age_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_free |-> valid_q[age_entry] && in_flight_q[age_entry] == 0 && !pending_q[age_entry]);
  a_takeover_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      takeover |-> in_flight_q[hit_entry] == 0 && !pending_q[hit_entry]);

  // An entry with packets in flight keeps its record into the next cycle
  logic [ENTRIES-1:0] owned_q;
  logic [ENTRIES-1:0][TAG_W-1:0] owned_tag_q;
  logic owned_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        owned_q[entry] <= valid_q[entry] && (in_flight_q[entry] != '0);
      end
    end
  end

  always_ff @(posedge clk) owned_tag_q <= tag_q;

  always_comb begin
    owned_lost = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (owned_q[entry] && (!valid_q[entry] || tag_q[entry] != owned_tag_q[entry])) begin
        owned_lost = 1'b1;
      end
    end
  end

  a_owned_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !owned_lost);

  // A notice always finds its own packet counted
  a_notice_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_dec |-> valid_q[notice_entry] &&
      (in_flight_q[notice_entry] != 0 || (c1_update && c1_entry == notice_entry)));

  // The tag stage copy equals the flops of its set in every cycle
  for (genvar way = 0; way < FLOW_WAYS; way++) begin : g_copy
    a_copy_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_ready |-> way_valid[way] == valid_q[{tag_set, 2'(way)}] &&
        way_pending[way] == pending_q[{tag_set, 2'(way)}] &&
        way_dirty[way] == dirty_q[{tag_set, 2'(way)}] &&
        way_idle[way] == (in_flight_q[{tag_set, 2'(way)}] == 0) &&
        (!way_valid[way] || way_tag[way] == tag_q[{tag_set, 2'(way)}]));
  end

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

endmodule

bind mgd_flow_cache mgd_flow_cache_chk u_flow_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .evict(in_take && (decision == ACT_MISS || decision == ACT_INSTALL)),
    .takeover(in_take && decision == ACT_TAKEOVER),
    .victim_entry(c0_victim_entry),
    .hit_entry(c0_hit_entry),
    .ready(ready),
    .tag_write(tag_write),
    .tag_write_set(tag_write_set),
    .tag_write_row(tag_write_row),
    .pending_q(pending_q),
    .in_flight_q(in_flight_q),
    .notice_dec(notice_dec),
    .notice_entry(notice_entry),
    .c1_update(c1_update),
    .c1_entry(c1_entry_q),
    .rematch_push(rematch_push),
    .held(c1_held),
    .rematch_reject_count(rematch_op.reject_count),
    .reject_count(c1_op_q.reject_count),
    .age_free(age_free),
    .age_entry(age_entry_q),
    .mismatch(c1_mismatch),
    .out_push(out_push),
    .out_tracked(out_desc.tracked),
    .tag_ready(tag_valid_q),
    .tag_set(tag_set_q),
    .way_valid(head_q.valid),
    .way_dirty(head_q.dirty),
    .way_pending(head_q.pending),
    .way_tag(head_q.tag),
    .way_idle(head_q.idle),
    .dirty_q(dirty_q)
);
