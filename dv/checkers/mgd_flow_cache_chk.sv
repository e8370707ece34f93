// Bound checker of mgd_flow_cache: ownership of context entries
module mgd_flow_cache_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                evict,
    input logic                                takeover,
    input logic [ENTRY_W-1:0]                  victim_entry,
    input logic [ENTRY_W-1:0]                  hit_entry,
    input logic [ENTRIES-1:0]                  valid_q,
    input logic [ENTRIES-1:0]                  pending_q,
    input logic [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    input logic                                notice_dec,
    input logic [ENTRY_W-1:0]                  notice_entry,
    input logic                                c1_update,
    input logic [ENTRY_W-1:0]                  c1_entry,
    input logic                                rematch_push,
    input logic [        1:0]                  reject_count,
    input logic                                age_free,
    input logic [ENTRY_W-1:0]                  age_entry
);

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

  // A notice always finds its own packet counted
  a_notice_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_dec |-> valid_q[notice_entry] &&
      (in_flight_q[notice_entry] != 0 || (c1_update && c1_entry == notice_entry)));

  // Candidates rejected per packet
  a_rejects :
  assert property (@(posedge clk) disable iff (!rst_n) rematch_push |-> reject_count < 2'(REJECTS));

endmodule

bind mgd_flow_cache mgd_flow_cache_chk u_flow_cache_chk (
    .clk(clk),
    .rst_n(rst_n),
    .evict(in_take && (decision == ACT_MISS || decision == ACT_INSTALL)),
    .takeover(in_take && decision == ACT_TAKEOVER),
    .victim_entry(c0_victim_entry),
    .hit_entry(c0_hit_entry),
    .valid_q(valid_q),
    .pending_q(pending_q),
    .in_flight_q(in_flight_q),
    .notice_dec(notice_dec),
    .notice_entry(notice_entry),
    .c1_update(c1_update),
    .c1_entry(c1_entry_q),
    .rematch_push(rematch_push),
    .reject_count(c1_op_q.reject_count),
    .age_free(age_free),
    .age_entry(age_entry_q)
);
