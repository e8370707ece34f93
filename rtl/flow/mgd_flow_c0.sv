// C0 of the context cache with its context arrays. C0 takes one op a cycle
// from three lanes (a fill with its first parked lookup, a replay, or the
// index result at the head) and decides from the tag stage's register of the
// head's set whether it hits, joins an open miss, misses, installs, takes over
// a displaced entry or waits. The lookup, carry and range arrays sit here with
// the write-back copies of the carry and range arrays.
module mgd_flow_c0
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Head op and its tag row
    input  logic                                                  in_valid,
    input  flow_op_t                                              in_op,
    input  index_result_t                                         in_result,
    input  logic                                                  index_hold,
    input  logic                                                  index_hold_wait,
    input  logic                                                  overload_active,
    input  logic                                                  out_room,
    input  logic                                                  tag_valid_q,
    input  logic          [                         FLOW_SET_W-1:0] tag_set_q,
    input  set_ways_t                                             head_q,
    // C1 and the late ownership write
    input  logic                                                  c1_valid_q,
    input  kind_e                                                 c1_kind_q,
    input  logic          [                            ENTRY_W-1:0] c1_entry_q,
    input  logic                                                  c1_write_q,
    input  logic          [                            ENTRY_W-1:0] c1_write_entry_q,
    // Aging sweep
    input  logic          [                            ENTRY_W-1:0] age_entry_q,
    input  tag_row_t                                              age_row,
    input  logic                                                  age_writeback,
    // Miss table, write-backs and parking
    input  logic                                                  busy_result,
    input  logic                                                  writeback_free,
    input  logic                                                  miss_free,
    input  logic          [                             MISS_W-1:0] miss_free_index,
    input  logic          [                             MISS_W-1:0] miss_of_record,
    input  logic                                                  park_fill_valid,
    input  logic          [                            ENTRY_W-1:0] park_fill_entry,
    /* verilator lint_off UNUSEDSIGNAL */  // carry and range only
    input  flow_record_t                                          park_fill_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                  park_free,
    input  logic                                                  replay_valid_q,
    /* verilator lint_off UNUSEDSIGNAL */  // its entry only
    input  parked_t                                               replay_q,
    /* verilator lint_on UNUSEDSIGNAL */
    // Side path
    input  logic                                                  carry_read,
    input  logic          [                            ENTRY_W-1:0] carry_read_entry,
    output carry_t                                                carry_read_data,
    input  logic                                                  carry_write,
    input  logic                                                  side_carry_write,
    input  logic          [                            ENTRY_W-1:0] carry_write_entry,
    input  carry_t                                                carry_write_data,
    input  logic                                                  range_read,
    input  logic          [                            ENTRY_W-1:0] range_read_entry,
    output flow_range_t                                           range_read_data,
    input  logic                                                  set_range,
    input  logic                                                  side_range_write,
    input  logic          [                            ENTRY_W-1:0] set_entry,
    input  flow_range_t                                           set_range_data,
    // Lookup array write of C1, and the reads of C1 and the write-backs
    input  logic                                                  l_write,
    input  logic          [                            ENTRY_W-1:0] l_write_entry,
    input  flow_key_t                                             l_write_key,
    input  flow_tcp_t                                             l_write_tcp,
    output logic          [$bits(flow_key_t)+$bits(flow_tcp_t)-1:0] l_read_raw,
    output logic          [                            CARRY_W-1:0] victim_carry_raw,
    output logic          [              $bits(flow_range_t)-1:0] victim_range_raw,
    // Decision and lanes
    output decision_e                                             decision,
    output logic                                                  in_take,
    output logic                                                  take_fill,
    output logic                                                  take_replay,
    output logic          [                            ENTRY_W-1:0] lane_entry,
    output logic                                                  eviction,
    output logic                                                  set_full,
    output logic          [                      FLOW_RECORD_W-1:0] c0_record,
    output logic          [                            ENTRY_W-1:0] c0_hit_entry,
    output logic          [                            ENTRY_W-1:0] c0_victim_entry,
    // Index write and displacement
    output index_write_t                                          index_write,
    output logic          [                                  3:0] displace_slot,
    output logic          [                      FLOW_RECORD_W-1:0] busy_query,
    // Miss allocation, write-back reservation and parking
    output logic                                                  miss_alloc,
    output logic          [                      FLOW_RECORD_W-1:0] miss_alloc_record,
    output logic          [                            ENTRY_W-1:0] miss_alloc_entry,
    output logic                                                  writeback_reserve,
    output logic          [                      FLOW_RECORD_W-1:0] writeback_record,
    output logic                                                  park_append,
    output logic          [                             MISS_W-1:0] park_append_miss,
    output parked_t                                               park_write_data,
    // What C1 takes
    output logic                                                  c1_valid_next,
    output logic          [                            ENTRY_W-1:0] c1_entry_next,
    output logic          [                         FLOW_SET_W-1:0] capture_set,
    output kind_e                                                 index_kind
);

  function automatic logic [FLOW_RECORD_W-1:0] record_of(input logic [FLOW_SET_W-1:0] set,
                                                         input logic [TAG_W-1:0] tag);
    return {tag, set};
  endfunction

  // Context arrays
  logic lane_hit;
  logic l_read;
  logic [ENTRY_W-1:0] l_read_entry;

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(flow_key_t) + $bits(flow_tcp_t))
  ) u_lookup_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (l_read),
      .read_addr (l_read_entry),
      .read_data (l_read_raw),
      .write_en  (l_write),
      .write_addr(l_write_entry),
      .write_data({l_write_key, l_write_tcp})
  );

  logic carry_array_read;
  logic [ENTRY_W-1:0] carry_array_read_entry;
  logic carry_array_write;
  logic [ENTRY_W-1:0] carry_array_write_entry;
  carry_t carry_array_write_data;
  logic [CARRY_W-1:0] carry_array_raw;

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(CARRY_W)
  ) u_carry_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (carry_array_read),
      .read_addr (carry_array_read_entry),
      .read_data (carry_array_raw),
      .write_en  (carry_array_write),
      .write_addr(carry_array_write_entry),
      .write_data(carry_array_write_data)
  );

  logic range_array_read;
  logic [ENTRY_W-1:0] range_array_read_entry;
  logic range_array_write;
  logic [ENTRY_W-1:0] range_array_write_entry;
  flow_range_t range_array_write_data;
  logic [$bits(flow_range_t)-1:0] range_array_raw;

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(flow_range_t))
  ) u_range_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (range_array_read),
      .read_addr (range_array_read_entry),
      .read_data (range_array_raw),
      .write_en  (range_array_write),
      .write_addr(range_array_write_entry),
      .write_data(range_array_write_data)
  );

  assign carry_read_data = carry_t'(carry_array_raw);
  assign range_read_data = flow_range_t'(range_array_raw);

  // Second copies of the carry and range arrays, read only for write-backs.
  // With one copy a dirty eviction needed both read ports in C0's cycle and
  // waited out every carry request and completion of the side path.
  logic victim_read;
  logic [ENTRY_W-1:0] victim_read_entry;

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(CARRY_W)
  ) u_carry_victim_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (victim_read),
      .read_addr (victim_read_entry),
      .read_data (victim_carry_raw),
      .write_en  (carry_array_write),
      .write_addr(carry_array_write_entry),
      .write_data(carry_array_write_data)
  );

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(flow_range_t))
  ) u_range_victim_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (victim_read),
      .read_addr (victim_read_entry),
      .read_data (victim_range_raw),
      .write_en  (range_array_write),
      .write_addr(range_array_write_entry),
      .write_data(range_array_write_data)
  );

  // C0: decision for the index lane

  // Victim way of a set. The op in C1 and the ownership write a cycle behind
  // it have not reached the head register yet, so their entries are never
  // victims.
  function automatic logic c1_holds(input logic [ENTRY_W-1:0] entry, input logic c1_valid,
                                    input kind_e kind, input logic [ENTRY_W-1:0] c1_entry,
                                    input logic write, input logic [ENTRY_W-1:0] write_entry);
    return c1_valid && (kind == KIND_HIT || kind == KIND_INSTALL) && c1_entry == entry ||
        write && write_entry == entry;
  endfunction

  logic [FLOW_SET_W-1:0] c0_set;
  logic c0_hit;
  logic [1:0] c0_hit_way;
  logic c0_victim_any;
  logic [1:0] c0_victim_way;
  logic c0_victim_dirty;
  logic [3:0] displace_pointer_q;
  logic displace_valid;
  logic [FLOW_RECORD_W-1:0] displace_record;
  logic displace_ready_q;
  logic displace_valid_q;
  logic [FLOW_RECORD_W-1:0] displace_record_q;

  // The victim entry of a displacement is picked from the rows a cycle
  // ahead and registered, and it is ready only while the op and the pointer
  // stay as they were
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      displace_ready_q <= 1'b0;
      displace_valid_q <= 1'b0;
    end else begin
      displace_ready_q <= in_valid && !in_take && decision != ACT_ROTATE;
      displace_valid_q <= in_valid && in_op.tracked && (displace_pointer_q[3] ?
          in_result.right[displace_pointer_q[2:0]].valid :
          in_result.left[displace_pointer_q[2:0]].valid);
    end
  end

  always_ff @(posedge clk) begin
    displace_record_q <= displace_pointer_q[3] ? in_result.right[displace_pointer_q[2:0]].record :
        in_result.left[displace_pointer_q[2:0]].record;
  end

  assign displace_valid = displace_valid_q;
  assign displace_record = displace_record_q;
  assign c0_record = (!in_result.found && in_result.place == PLACE_DISPLACE) ?
      displace_record : in_result.record;
  assign c0_set = c0_record[FLOW_SET_W-1:0];
  assign busy_query = displace_record;
  assign displace_slot = displace_pointer_q;

  logic tag_ready;

  assign tag_ready = tag_valid_q && tag_set_q == c0_set;

  always_comb begin
    logic found_invalid;
    logic found_clean;
    c0_hit = 1'b0;
    c0_hit_way = '0;
    c0_victim_any = 1'b0;
    c0_victim_way = '0;
    found_invalid = 1'b0;
    found_clean = 1'b0;
    for (int way = FLOW_WAYS - 1; way >= 0; way--) begin
      if (head_q.valid[way] && head_q.tag[way] == c0_record[FLOW_RECORD_W-1:FLOW_SET_W]) begin
        c0_hit = 1'b1;
        c0_hit_way = 2'(way);
      end
    end
    // Invalid ways first, then clean idle ones, then dirty idle ones
    for (int way = FLOW_WAYS - 1; way >= 0; way--) begin
      if (!head_q.valid[way]) begin
        found_invalid = 1'b1;
        c0_victim_any = 1'b1;
        c0_victim_way = 2'(way);
      end else if (!found_invalid && !head_q.pending[way] && head_q.idle[way] && !c1_holds(
              {c0_set, 2'(way)}, c1_valid_q, c1_kind_q, c1_entry_q, c1_write_q, c1_write_entry_q
          ) && !(found_clean && head_q.dirty[way])) begin
        c0_victim_any = 1'b1;
        c0_victim_way = 2'(way);
        found_clean   = !head_q.dirty[way];
      end
    end
  end

  assign c0_hit_entry = {c0_set, c0_hit_way};
  assign c0_victim_entry = {c0_set, c0_victim_way};
  assign c0_victim_dirty = head_q.valid[c0_victim_way] && head_q.dirty[c0_victim_way];

  logic writeback_ok;
  logic room_ok;
  logic displace_busy;

  assign writeback_ok = !c0_victim_dirty || writeback_free;
  // A lookup that goes back needs no room, because it owns its return slot
  assign room_ok = out_room;
  assign displace_busy = busy_result || (c0_hit && (head_q.pending[c0_hit_way] ||
      !head_q.idle[c0_hit_way] || c1_holds(
      c0_hit_entry, c1_valid_q, c1_kind_q, c1_entry_q, c1_write_q, c1_write_entry_q
  )));

  // While the buffer is past its overload threshold, a lookup that would
  // install a new flow, or read its record from DRAM on its last candidate,
  // is shed: it leaves untracked with the overload policy's fate and takes
  // no way. Hits and joins go on. A miss with more candidates behind it
  // reads its record as usual, because the flow's own record may be one of
  // them and cached with a packet in flight.
  always_comb begin
    decision = ACT_WAIT;
    set_full = 1'b0;
    if (in_valid) begin
      if (!in_op.tracked || (!in_result.found && in_result.place == PLACE_NONE)) begin
        decision = out_room ? ACT_PASS : ACT_WAIT;
      end else if (overload_active && !in_result.found) begin
        decision = out_room ? ACT_SHED : ACT_WAIT;
      end else if (!tag_ready) begin
        decision = ACT_WAIT;
      end else if (in_result.found) begin
        if (c0_hit && !head_q.pending[c0_hit_way]) begin
          decision = room_ok ? ACT_HIT : ACT_WAIT;
        end else if (c0_hit) begin
          decision = park_free ? ACT_JOIN : ACT_WAIT;
        end else if (overload_active && !in_result.more) begin
          decision = out_room ? ACT_SHED : ACT_WAIT;
        end else begin
          set_full = !c0_victim_any;
          decision = (c0_victim_any && miss_free && park_free && writeback_ok) ? ACT_MISS : ACT_WAIT;
        end
      end else if (in_result.place == PLACE_DISPLACE) begin
        if (!displace_ready_q) begin
          decision = ACT_WAIT;
        end else if (!displace_valid || displace_busy) begin
          decision = ACT_ROTATE;
        end else if (c0_hit) begin
          decision = out_room ? ACT_TAKEOVER : ACT_WAIT;
        end else begin
          set_full = !c0_victim_any;
          decision = (c0_victim_any && out_room && writeback_ok) ? ACT_INSTALL : ACT_WAIT;
        end
      end else begin
        set_full = !c0_victim_any;
        decision = (c0_victim_any && out_room && writeback_ok) ? ACT_INSTALL : ACT_WAIT;
      end
    end
    // Held behind an older lookup of its rows that holds a return slot
    if (index_hold) begin
      decision = ACT_HOLD;
      set_full = 1'b0;
    end else if (index_hold_wait &&
                 decision inside {ACT_PASS, ACT_SHED, ACT_INSTALL, ACT_TAKEOVER}) begin
      decision = ACT_WAIT;
    end
  end

  // Lane choice: fills, then replays, then the index lane
  assign take_fill = park_fill_valid && room_ok && !side_carry_write && !side_range_write;
  assign take_replay = !take_fill && replay_valid_q && room_ok;
  assign in_take = !take_fill && !take_replay && (decision != ACT_WAIT) && (decision != ACT_ROTATE);


  assign lane_hit = take_replay || (in_take && decision == ACT_HIT);
  assign lane_entry = take_replay ? replay_q.entry :
      ((decision == ACT_HIT || decision == ACT_JOIN || decision == ACT_TAKEOVER) ? c0_hit_entry : c0_victim_entry);
  assign eviction = in_take && (decision == ACT_MISS || decision == ACT_INSTALL) && c0_victim_dirty;

  // Array ports: the side path reads one copy and write-backs the other, and
  // both take every write, the side path's first
  assign l_read = lane_hit || eviction || age_writeback;
  assign l_read_entry = age_writeback ? age_entry_q : lane_entry;
  assign carry_array_read = carry_read;
  assign carry_array_read_entry = carry_read_entry;
  assign range_array_read = range_read;
  assign range_array_read_entry = range_read_entry;
  assign victim_read = eviction || age_writeback;
  assign victim_read_entry = age_writeback ? age_entry_q : c0_victim_entry;
  assign carry_array_write = carry_write || take_fill;
  assign carry_array_write_entry = side_carry_write ? carry_write_entry : park_fill_entry;
  assign carry_array_write_data = side_carry_write ? carry_write_data : park_fill_record.carry;
  assign range_array_write = set_range || take_fill;
  assign range_array_write_entry = side_range_write ? set_entry : park_fill_entry;
  assign range_array_write_data = side_range_write ? set_range_data : park_fill_record.range;


  // Miss allocation, write-back reservation, parking
  assign miss_alloc = in_take && decision == ACT_MISS;
  assign miss_alloc_record = c0_record;
  assign miss_alloc_entry = c0_victim_entry;
  assign writeback_reserve = eviction || age_writeback;
  // An eviction needs an op in I2 and the aging sweep steps only without one,
  // so the op picks the record, as it picks the tag row's write address
  assign writeback_record = !in_valid ? record_of(
      age_entry_q[ENTRY_W-1:2], age_row[age_entry_q[1:0]].tag
  ) : record_of(
      c0_set, head_q.tag[c0_victim_way]
  );
  flow_op_t parked_op;

  assign park_append = in_take && (decision == ACT_MISS || decision == ACT_JOIN);
  assign park_append_miss = (decision == ACT_MISS) ? miss_free_index : miss_of_record;
  always_comb begin
    parked_op = in_op;
    parked_op.parked = 1'b1;
  end

  assign park_write_data = '{
          op: parked_op,
          record: c0_record,
          entry: (decision == ACT_MISS) ? c0_victim_entry : c0_hit_entry
      };

  // Index write for installs
  always_comb begin
    index_write = '0;
    if (in_take && (decision == ACT_INSTALL || decision == ACT_TAKEOVER)) begin
      if (in_result.place == PLACE_ROW) begin
        index_write.row_valid = 1'b1;
        index_write.right = in_result.place_right;
        index_write.row = in_result.place_right ? in_op.right_row : in_op.left_row;
        index_write.data = in_result.place_right ? in_result.right : in_result.left;
        index_write.data[in_result.place_slot] = '{
            valid: 1'b1,
            fingerprint: in_op.fingerprint,
            record: c0_record
        };
      end else if (in_result.place == PLACE_STASH) begin
        index_write.stash_valid = 1'b1;
        index_write.stash_slot = in_result.stash_slot;
        index_write.stash = '{
            valid: 1'b1,
            fingerprint: in_op.fingerprint,
            left_row: in_op.left_row,
            right_row: in_op.right_row,
            record: c0_record
        };
      end else begin
        index_write.row_valid = 1'b1;
        index_write.right = displace_pointer_q[3];
        index_write.row = displace_pointer_q[3] ? in_op.right_row : in_op.left_row;
        index_write.data = displace_pointer_q[3] ? in_result.right : in_result.left;
        index_write.data[displace_pointer_q[2:0]].fingerprint = in_op.fingerprint;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      displace_pointer_q <= '0;
    end else if (!take_fill && !take_replay && decision == ACT_ROTATE) begin
      displace_pointer_q <= displace_pointer_q + 1'b1;
    end
  end


  // What C1 takes

  // An index op that C1 takes as a hit or an install was decided with its
  // set in the tag stage's register, so the set comes from that register
  // and not through the displaced record
  assign capture_set = take_fill ? park_fill_entry[ENTRY_W-1:2] :
      take_replay ? replay_q.entry[ENTRY_W-1:2] : in_valid ? tag_set_q : age_entry_q[ENTRY_W-1:2];

  assign c1_valid_next = take_fill || take_replay ||
      (in_take && decision != ACT_JOIN && decision != ACT_MISS);
  assign c1_entry_next = take_fill ? park_fill_entry : take_replay ? replay_q.entry :
      !in_valid ? age_entry_q :
      (decision == ACT_HIT || decision == ACT_TAKEOVER) ? c0_hit_entry : c0_victim_entry;
  assign index_kind = (decision == ACT_PASS || decision == ACT_SHED || decision == ACT_HOLD) ?
      KIND_PASS :
      (decision == ACT_HIT) ? KIND_HIT : KIND_INSTALL;

endmodule
