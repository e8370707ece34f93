// Formal environment of the flow tracker's context cache
module cache_formal
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic clk,
    input logic [63:0] time_ns,
    input logic [31:0] flow_timeout,
    input logic in_valid,
    input flow_op_t in_op,
    input index_result_t in_result,
    input logic in_next_valid,
    input logic [FLOW_SET_W-1:0] in_next_set,
    input logic in_queued_valid,
    input logic [FLOW_SET_W-1:0] in_queued_set,
    input logic miss_free,
    input logic [MISS_W-1:0] miss_free_index,
    input logic [MISS_W-1:0] miss_of_record,
    input logic fill_valid,
    input logic fill_error,
    input logic [MISS_W-1:0] fill_miss,
    input logic [ENTRY_W-1:0] fill_entry,
    input flow_record_t fill_record,
    input logic writeback_free,
    input logic busy_result,
    input logic out_room,
    input logic index_hold,
    input logic index_hold_wait,
    input logic c1_held,
    input logic notice_dec,
    input logic [ENTRY_W-1:0] notice_entry,
    input pkt_id_t notice_id,
    input logic [ENTRY_W-1:0] completion_entry,
    input logic range_read,
    input logic side_range_read,
    input logic [ENTRY_W-1:0] range_read_entry,
    input logic set_drop_flow,
    input logic set_range,
    input logic side_range_write,
    input logic [ENTRY_W-1:0] set_entry,
    input flow_range_t set_range_data,
    input logic [FLOW_RECORD_W-1:0] carry_lookup_record,
    input logic carry_read,
    input logic side_carry_read,
    input logic [ENTRY_W-1:0] carry_read_entry,
    input logic carry_write,
    input logic side_carry_write,
    input logic [ENTRY_W-1:0] carry_write_entry,
    input carry_t carry_write_data,
    input logic carry_lookahead_valid,
    input logic [FLOW_SET_W-1:0] carry_lookahead_set,
    input logic sweep_query_valid,
    input logic [FLOW_RECORD_W-1:0] sweep_query,
    input logic overload_active,
    input logic fail_closed
);

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic in_take;
  index_write_t index_write;
  logic miss_alloc;
  logic [FLOW_RECORD_W-1:0] miss_alloc_record;
  logic [ENTRY_W-1:0] miss_alloc_entry;
  logic miss_release;
  logic [MISS_W-1:0] miss_release_index;
  logic fill_take;
  logic writeback_reserve;
  logic [FLOW_RECORD_W-1:0] writeback_record;
  logic writeback_data_valid;
  flow_record_t writeback_data;
  logic [FLOW_RECORD_W-1:0] busy_query;
  logic out_push;
  flow_desc_t out_desc;
  logic rematch_push;
  flow_op_t rematch_op;
  logic hold_take;
  logic hold_take_q = 1'b0;
  logic packet_write;
  logic [CELL_W-1:0] packet_write_index;
  packet_entry_t packet_write_data;
  logic completion_drop_flow;
  logic completion_range_valid;
  logic [FLOW_GEN_W-1:0] completion_generation;
  flow_range_t range_read_data;
  logic carry_lookup_hit;
  logic [ENTRY_W-1:0] carry_lookup_entry;
  carry_t carry_read_data;
  logic carry_read_ok;
  logic [COUNTERS-1:0] count_pulse;
  logic sweep_cached;
  logic ready;
  logic [3:0] displace_slot;

  mgd_flow_cache u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .time_ns(time_ns),
      .flow_timeout(flow_timeout),
      .in_valid(in_valid),
      .in_op(in_op),
      .in_result(in_result),
      .in_next_valid(in_next_valid),
      .in_next_set(in_next_set),
      .in_queued_valid(in_queued_valid),
      .in_queued_set(in_queued_set),
      .miss_free(miss_free),
      .miss_free_index(miss_free_index),
      .miss_of_record(miss_of_record),
      .fill_valid(fill_valid),
      .fill_error(fill_error),
      .fill_miss(fill_miss),
      .fill_entry(fill_entry),
      .fill_record(fill_record),
      .writeback_free(writeback_free),
      .busy_result(busy_result),
      .out_room(out_room),
      .notice_dec(notice_dec),
      .notice_entry(notice_entry),
      .notice_id(notice_id),
      .completion_entry(completion_entry),
      .range_read(range_read),
      .side_range_read(side_range_read),
      .range_read_entry(range_read_entry),
      .set_drop_flow(set_drop_flow),
      .set_range(set_range),
      .side_range_write(side_range_write),
      .set_entry(set_entry),
      .set_range_data(set_range_data),
      .carry_lookup_record(carry_lookup_record),
      .carry_read(carry_read),
      .side_carry_read(side_carry_read),
      .carry_read_entry(carry_read_entry),
      .carry_write(carry_write),
      .side_carry_write(side_carry_write),
      .carry_write_entry(carry_write_entry),
      .carry_write_data(carry_write_data),
      .in_take(in_take),
      .index_write(index_write),
      .miss_alloc(miss_alloc),
      .miss_alloc_record(miss_alloc_record),
      .miss_alloc_entry(miss_alloc_entry),
      .miss_release(miss_release),
      .miss_release_index(miss_release_index),
      .fill_take(fill_take),
      .writeback_reserve(writeback_reserve),
      .writeback_record(writeback_record),
      .writeback_data_valid(writeback_data_valid),
      .writeback_data(writeback_data),
      .busy_query(busy_query),
      .out_push(out_push),
      .out_desc(out_desc),
      .rematch_push(rematch_push),
      .rematch_op(rematch_op),
      .index_hold(index_hold),
      .index_hold_wait(index_hold_wait),
      .c1_held(c1_held),
      .hold_take(hold_take),
      .take_parked(),
      .replay_op(),
      .c1_valid_q(),
      .c1_kind_q(),
      .c1_op_q(),
      .c1_mismatch(),
      .c1_finish(),
      .pool_give_back(),
      .pool_give_back_record(),
      .packet_write(packet_write),
      .packet_write_index(packet_write_index),
      .packet_write_data(packet_write_data),
      .completion_drop_flow(completion_drop_flow),
      .completion_range_valid(completion_range_valid),
      .completion_generation(completion_generation),
      .range_read_data(range_read_data),
      .carry_lookup_hit(carry_lookup_hit),
      .carry_lookup_entry(carry_lookup_entry),
      .carry_read_data(carry_read_data),
      .carry_read_ok(carry_read_ok),
      .carry_lookahead_valid(carry_lookahead_valid),
      .carry_lookahead_set(carry_lookahead_set),
      .sweep_query_valid(sweep_query_valid),
      .sweep_query(sweep_query),
      .sweep_cached(sweep_cached),
      .overload_active(overload_active),
      .fail_closed(fail_closed),
      .ready(ready),
      .displace_slot(displace_slot),
      .count_pulse(count_pulse)
  );

  // Nothing reaches the cache before its tag rows are cleared, as the
  // tracker keeps ingress closed until then
  always_comb begin
    if (!ready) begin
      assume (!in_valid && !fill_valid && !notice_dec && !set_drop_flow && !set_range &&
              !carry_write && !carry_read && !range_read);
    end
  end

  // The return slots hold a hit in C1, or an op that C0 took as held in the
  // cycle before, and nothing else
  always_ff @(posedge clk) hold_take_q <= hold_take;

  always_comb begin
    if (c1_held) begin
      assume (u_cache.c1_valid_q && (u_cache.c1_kind_q == KIND_HIT ||
              (u_cache.c1_kind_q == KIND_PASS && hold_take_q)));
    end
  end

  // Probes into the cache, the only internal names this environment reads:
  // the write port of the tag rows and the in-flight count of each entry
  logic [FLOW_WAYS-1:0] probe_tag_write;
  logic [FLOW_SET_W-1:0] probe_tag_write_set;
  way_tag_t probe_tag_write_data;
  logic [ENTRIES-1:0] probe_in_flight;

  assign probe_tag_write = u_cache.u_tags.tag_write;
  assign probe_tag_write_set = u_cache.u_tags.tag_write_set;
  assign probe_tag_write_data = u_cache.u_tags.tag_write_data;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_probe
    assign probe_in_flight[entry] = u_cache.in_flight_q[entry] != '0;
  end

  // Valid bits and tags as the tag rows hold them
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0][TAG_W-1:0] tag_q;

  always_ff @(posedge clk) begin
    for (int unsigned way = 0; way < FLOW_WAYS; way++) begin
      if (probe_tag_write[way]) begin
        valid_q[{probe_tag_write_set, 2'(way)}] <= probe_tag_write_data.valid;
        tag_q[{probe_tag_write_set, 2'(way)}]   <= probe_tag_write_data.tag;
      end
    end
  end

  // An entry with packets in flight keeps its record until they are gone
  logic [ENTRIES-1:0] owned_q;
  logic [ENTRIES-1:0][TAG_W-1:0] owned_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        owned_q[entry] <= valid_q[entry] && probe_in_flight[entry];
      end
    end
  end

  always_ff @(posedge clk) owned_tag_q <= tag_q;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk) begin
      if (rst_n && owned_q[entry]) begin
        a_owned_kept :
        assert (valid_q[entry] && tag_q[entry] == owned_tag_q[entry]);
      end
    end
  end

endmodule
