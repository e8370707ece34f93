// Bound checker of mgd_flow_tags: clear after reset, tag stage and ownership
module mgd_flow_tags_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        ready,
    input logic      [ FLOW_WAYS-1:0]                  tag_write,
    input logic      [FLOW_SET_W-1:0]                  tag_write_set,
    input way_tag_t                                    tag_write_data,
    input logic                                        tag_valid_q,
    input logic      [FLOW_SET_W-1:0]                  tag_set_q,
    input set_ways_t                                   head_q,
    input logic      [   ENTRIES-1:0]                  dirty_q,
    input logic      [   ENTRIES-1:0]                  pending_q,
    input logic      [   ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    input logic                                        notice_dec,
    input logic      [   ENTRY_W-1:0]                  notice_entry,
    input logic                                        c1_write,
    input logic      [   ENTRY_W-1:0]                  c1_write_entry,
    input logic                                        late_valid,
    input logic                                        late_fresh,
    input logic                                        late_allocate,
    input logic                                        late_miss,
    input logic      [   ENTRY_W-1:0]                  late_entry,
    input logic                                        in_valid,
    input logic                                        allocate,
    input logic                                        age_free
);

  // Valid bits and tags as the rows hold them, from their write port
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0][TAG_W-1:0] tag_q;

  always_ff @(posedge clk) begin
    for (int unsigned way = 0; way < FLOW_WAYS; way++) begin
      if (tag_write[way]) begin
        valid_q[{tag_write_set, 2'(way)}] <= tag_write_data.valid;
        tag_q[{tag_write_set, 2'(way)}]   <= tag_write_data.tag;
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

  logic nothing_in_flight;

  always_comb begin
    nothing_in_flight = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (in_flight_q[entry] != 0) nothing_in_flight = 1'b0;
    end
  end

  a_cleared_at_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready && !ready_q |-> valid_q == '0 && pending_q == '0 && nothing_in_flight);
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ready |-> tag_write == '1 && tag_write_data == '0 && !allocate && !age_free && !tag_valid_q);

  // C0 writes only with an op in I2, the aging sweep only without one
  a_write_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (allocate |-> in_valid) and (age_free |-> !in_valid));

  // The head register equals the rows and flops of its set in every cycle,
  // with C0's allocation of the cycle before, which the flops take a cycle
  // late
  logic [ENTRIES-1:0] pending_now;
  logic [ENTRIES-1:0] dirty_now;

  always_comb begin
    pending_now = pending_q;
    dirty_now   = dirty_q;
    if (late_allocate) begin
      pending_now[late_entry] = late_miss;
      dirty_now[late_entry]   = !late_miss;
    end
    if (late_valid && late_fresh) dirty_now[late_entry] = 1'b1;
  end

  for (genvar way = 0; way < FLOW_WAYS; way++) begin : g_copy
    a_copy_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_valid_q |-> head_q.valid[way] == valid_q[{tag_set_q, 2'(way)}] &&
        head_q.pending[way] == pending_now[{tag_set_q, 2'(way)}] &&
        head_q.dirty[way] == dirty_now[{tag_set_q, 2'(way)}] &&
        head_q.idle[way] == (in_flight_q[{tag_set_q, 2'(way)}] == 0) &&
        (!head_q.valid[way] || head_q.tag[way] == tag_q[{tag_set_q, 2'(way)}]));
  end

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
      (in_flight_q[notice_entry] != 0 || (c1_write && c1_write_entry == notice_entry)));

  c_clear_done :
  cover property (@(posedge clk) disable iff (!rst_n) ready && !ready_q);

endmodule

bind mgd_flow_tags mgd_flow_tags_chk u_flow_tags_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .tag_write(tag_write),
    .tag_write_set(tag_write_set),
    .tag_write_data(tag_write_data),
    .tag_valid_q(tag_valid_q),
    .tag_set_q(tag_set_q),
    .head_q(head_q),
    .dirty_q(dirty_q),
    .pending_q(pending_q),
    .in_flight_q(in_flight_q),
    .notice_dec(notice_dec),
    .notice_entry(notice_entry),
    .c1_write(c1_write),
    .c1_write_entry(c1_write_entry),
    .late_valid(late_valid),
    .late_fresh(late_fresh),
    .late_allocate(late_allocate),
    .late_miss(late_miss),
    .late_entry(late_entry),
    .in_valid(in_valid),
    .allocate(allocate),
    .age_free(age_free)
);
