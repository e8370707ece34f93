// Context cache of the flow tracker, 4-way set-associative over record
// numbers. Ops reach the C0 stage from three lanes (fills, replays of joined
// lookups, then index results) and every tag, miss and ownership decision is
// made there, for index results against a registered copy of the set's ways.
// C1 compares the key, applies the TCP case table and takes ownership. A
// lookup that can not proceed waits in front of C0 while fills, replays and
// the side path go on, so a set whose ways are all in flight always drains.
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
    input  logic          [   FLOW_SET_W-1:0] in_next_set,
    output logic                              in_take,
    output index_write_t                      index_write,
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
    /* verilator lint_off UNUSEDSIGNAL */  // padding bits
    input  flow_record_t                      fill_record,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input  logic                              rematch_room,
    output logic                              rematch_push,
    output flow_op_t                          rematch_op,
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
    input  logic          [   FLOW_SET_W-1:0] carry_lookahead_set,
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

  typedef enum logic [1:0] {
    KIND_PASS,
    KIND_HIT,
    KIND_INSTALL,
    KIND_FILL
  } kind_e;

  typedef struct packed {
    flow_op_t op;
    logic [FLOW_RECORD_W-1:0] record;
    logic [ENTRY_W-1:0] entry;
  } parked_t;

  localparam int unsigned PARKED_W = $bits(parked_t);

  // Per-entry state that the side path and C1 update by entry number. The
  // tags and valid bits sit in the tag rows below.
  logic [ENTRIES-1:0] dirty_q;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q;
  logic [ENTRIES-1:0] drop_flow_q;
  logic [ENTRIES-1:0] range_valid_q;
  logic [ENTRIES-1:0] carry_ok_q;
  logic [ENTRIES-1:0][FLOW_GEN_W-1:0] generation_q;
  logic [ENTRIES-1:0] last_valid_q;
  logic [ENTRIES-1:0] untrusted_q;
  logic [FLOW_GEN_W-1:0] next_generation_q;

  function automatic logic [FLOW_RECORD_W-1:0] record_of(input logic [FLOW_SET_W-1:0] set,
                                                         input logic [TAG_W-1:0] tag);
    return {tag, set};
  endfunction

  // C1 registers, declared early for the C0 ownership check
  logic c1_valid_q;
  kind_e c1_kind_q;
  flow_op_t c1_op_q;
  logic [FLOW_RECORD_W-1:0] c1_record_q;
  logic [ENTRY_W-1:0] c1_entry_q;
  flow_key_t c1_fill_key_q;
  flow_tcp_t c1_fill_tcp_q;
  logic c1_writeback_q;
  logic [FLOW_WAYS-1:0][FLOW_GEN_W-1:0] c1_set_generation_q;
  logic [FLOW_WAYS-1:0][3:0] c1_set_flags_q;

  logic c1_shed_q;
  logic c1_shed_drop_q;

  // Tag rows are written invalid after reset, one set a cycle, and lookups
  // wait until every row is written
  logic clear_active_q;
  logic [FLOW_SET_W-1:0] clear_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b1;
      clear_set_q <= '0;
    end else if (clear_active_q) begin
      clear_set_q <= clear_set_q + 1'b1;
      if (clear_set_q == FLOW_SET_W'(FLOW_SETS - 1)) begin
        clear_active_q <= 1'b0;
      end
    end
  end

  assign ready = !clear_active_q;

  // Tag rows, one row of four ways per set. Four copies take the same
  // writes, one for each reader: the tag stage, the carry lookup, the aging
  // sweep and the table sweep. A write replaces the whole row. A read in the
  // cycle of a write returns the old row, so the row written in the cycle
  // before is forwarded into every read.
  localparam int unsigned TAG_ROW_W = $bits(tag_row_t);
  localparam int unsigned TAG_READERS = 4;
  localparam int unsigned READ_TAG_STAGE = 0;
  localparam int unsigned READ_CARRY = 1;
  localparam int unsigned READ_AGE = 2;
  localparam int unsigned READ_SWEEP = 3;

  logic tag_write;
  logic [FLOW_SET_W-1:0] tag_write_set;
  tag_row_t tag_write_row;
  logic tag_last_q;
  logic [FLOW_SET_W-1:0] tag_last_set_q;
  tag_row_t tag_last_row_q;
  logic [FLOW_SET_W-1:0] tag_read_set[TAG_READERS];
  logic [FLOW_SET_W-1:0] tag_read_set_q[TAG_READERS];
  tag_row_t tag_read_row[TAG_READERS];

  for (genvar reader = 0; reader < TAG_READERS; reader++) begin : g_tag_rows
    logic [TAG_ROW_W-1:0] read_raw;

    mgd_ram_1r1w #(
        .DEPTH(FLOW_SETS),
        .WIDTH(TAG_ROW_W)
    ) u_rows (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (1'b1),
        .read_addr (tag_read_set[reader]),
        .read_data (read_raw),
        .write_en  (tag_write),
        .write_addr(tag_write_set),
        .write_data(tag_write_row)
    );

    always_ff @(posedge clk) begin
      tag_read_set_q[reader] <= tag_read_set[reader];
    end

    assign tag_read_row[reader] = (tag_last_q && tag_last_set_q == tag_read_set_q[reader]) ?
        tag_last_row_q : tag_row_t'(read_raw);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_last_q <= 1'b0;
    end else begin
      tag_last_q <= tag_write;
    end
  end

  always_ff @(posedge clk) begin
    tag_last_set_q <= tag_write_set;
    tag_last_row_q <= tag_write_row;
  end

  assign tag_read_set[READ_CARRY] = carry_lookahead_set;
  assign tag_read_set[READ_SWEEP] = sweep_query[FLOW_SET_W-1:0];

  // Late write of C0, declared early for the aging sweep
  logic late_valid_q;
  logic late_fresh_q;
  logic [ENTRY_W-1:0] late_entry_q;
  logic [FLOW_GEN_W-1:0] late_generation_q;

  // Release notice stage of the last-packet check
  logic notice_last_q;
  logic [ENTRY_W-1:0] notice_last_entry_q;
  pkt_id_t notice_last_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_last_q <= 1'b0;
    end else begin
      notice_last_q <= notice_dec;
    end
  end

  always_ff @(posedge clk) begin
    if (notice_dec) begin
      notice_last_entry_q <= notice_entry;
      notice_last_id_q <= notice_id;
    end
  end

  // Context arrays
  logic l_read;
  logic [ENTRY_W-1:0] l_read_entry;
  logic [$bits(flow_key_t)+$bits(flow_tcp_t)-1:0] l_read_raw;
  logic l_write;
  logic [ENTRY_W-1:0] l_write_entry;
  flow_key_t l_write_key;
  flow_tcp_t l_write_tcp;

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

  // Side reads of the flops. A completion's flags are read a stage early, at
  // the entry of its range read, and a flag set by the completion ahead of it
  // in that cycle is forwarded. Nothing else changes the flags or generation
  // of an entry with packets in flight.
  logic completion_drop_flow_q;
  logic completion_range_valid_q;
  logic [FLOW_GEN_W-1:0] completion_generation_q;
  logic set_drop_flow_last_q;
  logic set_range_last_q;
  logic [ENTRY_W-1:0] set_entry_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_drop_flow_last_q <= 1'b0;
      set_range_last_q <= 1'b0;
    end else begin
      set_drop_flow_last_q <= set_drop_flow;
      set_range_last_q <= set_range;
    end
  end

  always_ff @(posedge clk) begin
    completion_drop_flow_q <= drop_flow_q[range_read_entry];
    completion_range_valid_q <= range_valid_q[range_read_entry];
    completion_generation_q <= generation_q[range_read_entry];
    set_entry_last_q <= set_entry;
  end

  assign completion_drop_flow = completion_drop_flow_q ||
      (set_drop_flow_last_q && set_entry_last_q == completion_entry);
  assign completion_range_valid = completion_range_valid_q ||
      (set_range_last_q && set_entry_last_q == completion_entry);
  assign completion_generation = completion_generation_q;

  // The carry lookup's row was read a cycle ahead from the request. The
  // carry-written bit is read for all four ways beside the tag compare,
  // because the side path reads the array at the entry it finds.
  always_comb begin
    carry_lookup_hit   = 1'b0;
    carry_lookup_entry = {carry_lookup_record[FLOW_SET_W-1:0], 2'd0};
    carry_read_ok      = 1'b0;
    for (int way = 0; way < FLOW_WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = {carry_lookup_record[FLOW_SET_W-1:0], 2'(way)};
      if (tag_read_row[READ_CARRY][way].valid &&
          tag_read_row[READ_CARRY][way].tag == carry_lookup_record[FLOW_RECORD_W-1:FLOW_SET_W]) begin
        carry_lookup_hit   = 1'b1;
        carry_lookup_entry = entry;
        carry_read_ok      = carry_ok_q[entry];
      end
    end
  end

  // Table sweep: is its record cached, by set and tag
  logic [FLOW_RECORD_W-1:0] sweep_query_q;

  always_ff @(posedge clk) begin
    sweep_query_q <= sweep_query;
  end

  always_comb begin
    sweep_cached = 1'b0;
    for (int way = 0; way < FLOW_WAYS; way++) begin
      if ((tag_read_row[READ_SWEEP][way].valid ||
           pending_q[{sweep_query_q[FLOW_SET_W-1:0], 2'(way)}]) &&
          tag_read_row[READ_SWEEP][way].tag == sweep_query_q[FLOW_RECORD_W-1:FLOW_SET_W]) begin
        sweep_cached = 1'b1;
      end
    end
  end

  // Parking of joined lookups, one list per miss
  logic park_write;
  logic [PARK_W-1:0] park_write_slot;
  parked_t park_write_data;
  logic park_read;
  logic [PARK_W-1:0] park_read_slot;
  logic [PARKED_W-1:0] park_read_raw;

  mgd_ram_1r1w #(
      .DEPTH(PARK_SLOTS),
      .WIDTH(PARKED_W)
  ) u_park (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (park_read),
      .read_addr (park_read_slot),
      .read_data (park_read_raw),
      .write_en  (park_write),
      .write_addr(park_write_slot),
      .write_data(park_write_data)
  );

  logic [PARK_SLOTS-1:0] park_used_q;
  logic [PARK_W-1:0] park_next_q[PARK_SLOTS];
  logic [PARK_W-1:0] list_head_q[FLOW_MISSES];
  logic [PARK_W-1:0] list_tail_q[FLOW_MISSES];
  logic [FLOW_MISSES-1:0] list_busy_q;
  logic park_free;
  logic [PARK_W-1:0] park_free_slot;

  always_comb begin
    park_free = 1'b0;
    park_free_slot = '0;
    for (int slot = PARK_SLOTS - 1; slot >= 0; slot--) begin
      if (!park_used_q[slot]) begin
        park_free = 1'b1;
        park_free_slot = PARK_W'(slot);
      end
    end
  end

  // Drain queue: filled misses whose lists replay in order
  logic [MISS_W-1:0] drain_miss_q[FLOW_MISSES];
  logic [ENTRY_W-1:0] drain_entry_q[FLOW_MISSES];
  logic [MISS_W:0] drain_count_q;
  logic [MISS_W-1:0] drain_head_q;
  logic [MISS_W-1:0] drain_tail_q;
  logic [MISS_W-1:0] drain_miss;
  logic [1:0] replay_out_q;
  logic replay_loading_q;
  logic replay_valid_q;
  parked_t replay_q;
  logic replay_fetch;
  logic drain_done;
  logic take_fill;
  logic take_replay;
  logic park_append;
  logic [MISS_W-1:0] park_append_miss;

  assign drain_miss = drain_miss_q[drain_head_q];
  assign replay_fetch = (drain_count_q != 0) && list_busy_q[drain_miss] &&
      !replay_loading_q && (!replay_valid_q || take_replay);
  assign park_read = replay_fetch;
  assign park_read_slot = list_head_q[drain_miss];
  assign drain_done = (drain_count_q != 0) && !list_busy_q[drain_miss] &&
      (replay_out_q == 0) && !(park_append && park_append_miss == drain_miss);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_loading_q <= 1'b0;
      replay_valid_q <= 1'b0;
      replay_out_q <= '0;
    end else begin
      replay_loading_q <= replay_fetch;
      if (replay_loading_q) begin
        replay_valid_q <= 1'b1;
      end else if (take_replay) begin
        replay_valid_q <= 1'b0;
      end
      replay_out_q <= replay_out_q + 2'(replay_fetch) - 2'(take_replay);
    end
  end

  always_ff @(posedge clk) begin
    if (replay_loading_q) begin
      replay_q <= parked_t'(park_read_raw);
    end
  end

  // C0: decision for the index lane
  typedef enum logic [3:0] {
    ACT_WAIT,
    ACT_PASS,
    ACT_HIT,
    ACT_JOIN,
    ACT_MISS,
    ACT_INSTALL,
    ACT_TAKEOVER,
    ACT_ROTATE,
    ACT_SHED
  } decision_e;

  decision_e decision;

  // C0: victim way of a set
  function automatic logic c1_holds(input logic [ENTRY_W-1:0] entry, input logic c1_valid,
                                    input kind_e kind, input logic [ENTRY_W-1:0] c1_entry);
    return c1_valid && (kind == KIND_HIT || kind == KIND_INSTALL) && c1_entry == entry;
  endfunction

  logic [FLOW_RECORD_W-1:0] c0_record;
  logic [FLOW_SET_W-1:0] c0_set;
  logic c0_hit;
  logic [1:0] c0_hit_way;
  logic [ENTRY_W-1:0] c0_hit_entry;
  logic c0_victim_any;
  logic [1:0] c0_victim_way;
  logic [ENTRY_W-1:0] c0_victim_entry;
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
    end else begin
      displace_ready_q <= in_valid && !in_take && decision != ACT_ROTATE;
    end
  end

  always_ff @(posedge clk) begin
    displace_valid_q <= displace_pointer_q[3] ? in_result.right[displace_pointer_q[2:0]].valid :
        in_result.left[displace_pointer_q[2:0]].valid;
    displace_record_q <= displace_pointer_q[3] ? in_result.right[displace_pointer_q[2:0]].record :
        in_result.left[displace_pointer_q[2:0]].record;
  end

  assign displace_valid = displace_valid_q;
  assign displace_record = displace_record_q;
  assign c0_record = (!in_result.found && in_result.place == PLACE_DISPLACE) ?
      displace_record : in_result.record;
  assign c0_set = c0_record[FLOW_SET_W-1:0];
  assign busy_query = displace_record;

  // Tag stage. C0 decides from a register that holds the four ways of the
  // head op's set, kept exact by applying every update of that set. The row
  // of the next op is read from the tag rows a cycle ahead, as soon as the
  // index has chosen its record, and the per-entry bits of that set are read
  // by the registered set number in the cycle after. An op whose row is not
  // in a register yet waits a cycle.
  typedef struct packed {
    logic [FLOW_WAYS-1:0] valid;
    logic [FLOW_WAYS-1:0] dirty;
    logic [FLOW_WAYS-1:0] pending;
    logic [FLOW_WAYS-1:0] idle;
    logic [FLOW_WAYS-1:0][TAG_W-1:0] tag;
  } ways_t;

  logic tag_valid_q;
  logic [FLOW_SET_W-1:0] tag_set_q;
  ways_t head_q;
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
              {c0_set, 2'(way)}, c1_valid_q, c1_kind_q, c1_entry_q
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
  logic set_full;
  logic displace_busy;

  assign writeback_ok = !c0_victim_dirty ||
      (writeback_free && !side_carry_read && !side_range_read);
  // Only a key compare can send an op back to the index
  assign room_ok = out_room && rematch_room;
  assign displace_busy = busy_result || (c0_hit && (head_q.pending[c0_hit_way] ||
      !head_q.idle[c0_hit_way] || c1_holds(
      c0_hit_entry, c1_valid_q, c1_kind_q, c1_entry_q
  )));

  // While the buffer is past its overload threshold, a lookup that would
  // read its record from DRAM or install a new flow is shed: it leaves
  // untracked with the overload policy's fate and takes no way. Hits and
  // joins go on. A flow with a packet in flight always holds its way, so a
  // shed packet can not pass an earlier packet of its flow.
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
        end else if (overload_active) begin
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
  end

  // Lane choice: fills, then replays, then the index lane
  assign take_fill = fill_valid && !side_carry_write && !side_range_write;
  assign take_replay = !take_fill && replay_valid_q && room_ok;
  assign fill_take = take_fill;
  assign in_take = !take_fill && !take_replay && (decision != ACT_WAIT) && (decision != ACT_ROTATE);

  logic lane_hit;
  logic [ENTRY_W-1:0] lane_entry;
  logic eviction;

  // Aging sweep: one entry every AGE_STEP_CYCLES, taken only in a cycle with
  // no lookup, fill, replay or side read, so it uses spare array ports. An
  // idle entry used since the last pass is only marked unused, and an idle
  // unused one is written back if dirty and freed. The conditions come from
  // registers, to keep the sweep off the lookup decision.
  logic [ENTRY_W-1:0] age_entry_q;
  logic [$clog2(AGE_STEP_CYCLES)-1:0] age_timer_q;
  logic [ENTRIES-1:0] used_q;
  logic age_slot;
  logic age_idle;
  logic age_step;
  logic age_free;
  logic age_writeback;

  // The aging sweep's row is read at its entry in every cycle, and the timer
  // keeps it from stepping again before the row of a new entry is out
  tag_row_t age_row;

  assign tag_read_set[READ_AGE] = age_entry_q[ENTRY_W-1:2];
  assign age_row = tag_read_row[READ_AGE];
  assign age_slot = age_timer_q == 0 && !clear_active_q && !in_valid && !fill_valid &&
      !replay_valid_q && !replay_loading_q && !side_carry_read && !side_range_read;
  assign age_idle = age_row[age_entry_q[1:0]].valid && !pending_q[age_entry_q] &&
      in_flight_q[age_entry_q] == 0 && !(c1_valid_q && c1_entry_q == age_entry_q) &&
      !(late_valid_q && late_entry_q == age_entry_q);
  assign age_step = age_slot && !(age_idle && !used_q[age_entry_q] && dirty_q[age_entry_q] &&
      !writeback_free);
  assign age_free = age_step && age_idle && !used_q[age_entry_q];
  assign age_writeback = age_free && dirty_q[age_entry_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_entry_q <= '0;
      age_timer_q <= '1;
    end else if (age_step) begin
      age_entry_q <= age_entry_q + 1'b1;
      age_timer_q <= '1;
    end else if (age_timer_q != 0) begin
      age_timer_q <= age_timer_q - 1'b1;
    end
  end

  assign lane_hit = take_replay || (in_take && decision == ACT_HIT);
  assign lane_entry = take_replay ? replay_q.entry :
      ((decision == ACT_HIT || decision == ACT_JOIN || decision == ACT_TAKEOVER) ? c0_hit_entry : c0_victim_entry);
  assign eviction = in_take && (decision == ACT_MISS || decision == ACT_INSTALL) && c0_victim_dirty;

  // Array ports: side first
  assign l_read = lane_hit || eviction || age_writeback;
  assign l_read_entry = age_writeback ? age_entry_q : lane_entry;
  assign carry_array_read = carry_read || eviction || age_writeback;
  assign carry_array_read_entry = side_carry_read ? carry_read_entry :
      age_writeback ? age_entry_q : c0_victim_entry;
  assign range_array_read = range_read || eviction || age_writeback;
  assign range_array_read_entry = side_range_read ? range_read_entry :
      age_writeback ? age_entry_q : c0_victim_entry;
  assign carry_array_write = carry_write || take_fill;
  assign carry_array_write_entry = side_carry_write ? carry_write_entry : fill_entry;
  assign carry_array_write_data = side_carry_write ? carry_write_data : fill_record.carry;
  assign range_array_write = set_range || take_fill;
  assign range_array_write_entry = side_range_write ? set_entry : fill_entry;
  assign range_array_write_data = side_range_write ? set_range_data : fill_record.range;

  // Miss allocation, write-back reservation, parking
  assign miss_alloc = in_take && decision == ACT_MISS;
  assign miss_alloc_record = c0_record;
  assign miss_alloc_entry = c0_victim_entry;
  assign writeback_reserve = eviction || age_writeback;
  assign writeback_record = age_writeback ? record_of(
      age_entry_q[ENTRY_W-1:2], age_row[age_entry_q[1:0]].tag
  ) : record_of(
      c0_set, head_q.tag[c0_victim_way]
  );
  flow_op_t parked_op;

  assign park_append = in_take && (decision == ACT_MISS || decision == ACT_JOIN);
  assign park_append_miss = (decision == ACT_MISS) ? miss_free_index : miss_of_record;
  assign park_write = park_append;
  assign park_write_slot = park_free_slot;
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

  // Parking lists and drain queue
  logic list_pop;

  assign list_pop = replay_fetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_used_q   <= '0;
      list_busy_q   <= '0;
      drain_count_q <= '0;
      drain_head_q  <= '0;
      drain_tail_q  <= '0;
    end else begin
      if (list_pop) begin
        park_used_q[list_head_q[drain_miss]] <= 1'b0;
      end
      if (park_append) begin
        park_used_q[park_free_slot] <= 1'b1;
      end
      if (list_pop && !(park_append && park_append_miss == drain_miss) &&
          list_head_q[drain_miss] == list_tail_q[drain_miss]) begin
        list_busy_q[drain_miss] <= 1'b0;
      end
      if (park_append) begin
        list_busy_q[park_append_miss] <= 1'b1;
      end
      drain_count_q <= drain_count_q + (MISS_W + 1)'(take_fill) - (MISS_W + 1)'(drain_done);
      if (take_fill) begin
        drain_tail_q <= drain_tail_q + 1'b1;
      end
      if (drain_done) begin
        drain_head_q <= drain_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_pop) begin
      list_head_q[drain_miss] <= park_next_q[list_head_q[drain_miss]];
    end
    if (park_append) begin
      if (!list_busy_q[park_append_miss] ||
          (list_pop && drain_miss == park_append_miss &&
           list_head_q[drain_miss] == list_tail_q[drain_miss])) begin
        list_head_q[park_append_miss] <= park_free_slot;
      end else begin
        park_next_q[list_tail_q[park_append_miss]] <= park_free_slot;
      end
      list_tail_q[park_append_miss] <= park_free_slot;
    end
    if (take_fill) begin
      drain_miss_q[drain_tail_q]  <= fill_miss;
      drain_entry_q[drain_tail_q] <= fill_entry;
    end
  end

  assign miss_release = drain_done;
  assign miss_release_index = drain_miss;

  // C0 writes the generation and flags of a taken entry a cycle late, from
  // registers, to keep its decision off the enables of the whole array. Only
  // the C1 capture and the aging sweep can read the entry in between, and
  // both take the late write into account.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
    end else begin
      late_valid_q <= in_take &&
          (decision == ACT_MISS || decision == ACT_INSTALL || decision == ACT_TAKEOVER);
    end
  end

  always_ff @(posedge clk) begin
    late_fresh_q <= decision == ACT_INSTALL || decision == ACT_TAKEOVER;
    late_entry_q <= lane_entry;
    late_generation_q <= next_generation_q;
  end

  // C1 stage registers
  logic [FLOW_SET_W-1:0] capture_set;
  logic c1_valid_next;

  assign capture_set = take_fill ? fill_entry[ENTRY_W-1:2] :
      take_replay ? replay_q.entry[ENTRY_W-1:2] : in_valid ? c0_set : age_entry_q[ENTRY_W-1:2];
  logic [ENTRY_W-1:0] c1_entry_next;

  assign c1_valid_next = take_fill || take_replay ||
      (in_take && decision != ACT_JOIN && decision != ACT_MISS);
  assign c1_entry_next = take_fill ? fill_entry : take_replay ? replay_q.entry :
      !in_valid ? age_entry_q :
      (decision == ACT_HIT || decision == ACT_TAKEOVER) ? c0_hit_entry : c0_victim_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= c1_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    c1_writeback_q <= eviction || age_writeback;
    if (take_fill) begin
      c1_kind_q <= KIND_FILL;
      c1_fill_key_q <= fill_record.key;
      c1_fill_tcp_q <= fill_record.tcp;
    end else if (take_replay) begin
      c1_kind_q <= KIND_HIT;
      c1_op_q <= replay_q.op;
      c1_record_q <= replay_q.record;
    end else begin
      c1_kind_q <= (decision == ACT_PASS || decision == ACT_SHED) ? KIND_PASS :
          (decision == ACT_HIT) ? KIND_HIT : KIND_INSTALL;
      c1_op_q <= in_op;
      c1_record_q <= c0_record;
    end
    c1_shed_q <= !take_fill && !take_replay && decision == ACT_SHED;
    c1_shed_drop_q <= fail_closed;
    c1_entry_q <= c1_entry_next;
    // The four ways of the set are captured before the victim is known and
    // the victim's way is picked in C1, to keep the victim choice off this path
    for (int way = 0; way < FLOW_WAYS; way++) begin
      c1_set_generation_q[way] <= generation_q[{capture_set, 2'(way)}];
      c1_set_flags_q[way] <= {
        carry_ok_q[{capture_set, 2'(way)}],
        range_valid_q[{capture_set, 2'(way)}],
        drop_flow_q[{capture_set, 2'(way)}],
        1'b0
      };
      if (late_valid_q && late_fresh_q && late_entry_q == {capture_set, 2'(way)}) begin
        c1_set_generation_q[way] <= late_generation_q;
        c1_set_flags_q[way] <= '0;
      end
    end
  end

  // C1: lookup array data with forwarding of the previous write
  logic l_last_valid_q;
  logic [ENTRY_W-1:0] l_last_entry_q;
  flow_key_t l_last_key_q;
  flow_tcp_t l_last_tcp_q;
  flow_key_t c1_key;
  flow_tcp_t c1_tcp;

  always_comb begin
    {c1_key, c1_tcp} = l_read_raw;
    if (l_last_valid_q && l_last_entry_q == c1_entry_q) begin
      c1_key = l_last_key_q;
      c1_tcp = l_last_tcp_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_last_valid_q <= 1'b0;
    end else begin
      l_last_valid_q <= l_write;
    end
  end

  always_ff @(posedge clk) begin
    l_last_entry_q <= l_write_entry;
    l_last_key_q   <= l_write_key;
    l_last_tcp_q   <= l_write_tcp;
  end

  // Write-back record from the evicted entry
  always_comb begin
    writeback_data = '0;
    writeback_data.key = c1_key;
    writeback_data.tcp = c1_tcp;
    writeback_data.generation = c1_set_generation_q[c1_entry_q[1:0]];
    {writeback_data.carry_ok, writeback_data.range_valid, writeback_data.drop_flow,
     writeback_data.spare} = c1_set_flags_q[c1_entry_q[1:0]];
    writeback_data.range = range_read_data;
    writeback_data.carry = carry_read_data;
  end

  assign writeback_data_valid = c1_writeback_q;

  // C1: key check, TCP case table and ownership
  logic [TIME_W-1:0] now;
  logic key_match;
  logic c1_give_up;
  logic c1_lookup;
  logic c1_mismatch;
  logic c1_held;
  logic c1_back;
  logic c1_finish;
  logic c1_update;
  logic timed_out;
  logic untrusted;
  logic restart;
  logic fresh;
  logic is_tcp;
  logic syn;
  logic [31:0] seq;
  logic [31:0] seq_end;
  tcp_case_e tcp_case;
  flow_tcp_t tcp_next;
  logic [FLOW_GEN_W-1:0] c1_generation;
  logic pred_valid;

  assign now = time_ns[TIME_SHIFT+:TIME_W];
  assign key_match = c1_key == c1_op_q.key;
  assign c1_lookup = c1_valid_q && (c1_kind_q == KIND_HIT || c1_kind_q == KIND_INSTALL);
  // A record read with an error response is claimed by the first lookup
  // replayed on it, without a key compare, and restarts as a new flow
  assign untrusted = c1_kind_q == KIND_HIT && untrusted_q[c1_entry_q];
  assign c1_mismatch = c1_valid_q && c1_kind_q == KIND_HIT && !key_match && !untrusted && !c1_held;
  // A packet that has already rejected REJECTS candidates and meets one more
  // false match passes untracked instead of going back to the index. Equal
  // hash seeds or a chosen key set can make this happen.
  assign c1_give_up = c1_mismatch && c1_op_q.reject_count == 2'(REJECTS);
  assign c1_update = c1_lookup && !c1_mismatch && !c1_held;

  // Lookups on their way back to the index
  logic [RETURN_SLOTS-1:0] return_valid_q;
  logic [RETURN_SLOTS-1:0][FLOW_ROW_W-1:0] return_row_q;
  logic [RETURN_SLOTS-1:0][FLOW_FINGERPRINT_W-1:0] return_fingerprint_q;
  logic [RETURN_SLOTS-1:0][RETURN_SLOTS-1:0] return_after_q;
  logic [RETURN_SLOTS-1:0] return_same_rows;
  logic return_free_any;
  logic [RETURN_SLOT_W-1:0] return_free_slot;
  logic return_take;
  logic return_release;

  always_comb begin
    return_free_any  = 1'b0;
    return_free_slot = '0;
    for (int slot = RETURN_SLOTS - 1; slot >= 0; slot--) begin
      return_same_rows[slot] = return_valid_q[slot] &&
          return_row_q[slot] == c1_op_q.left_row &&
          return_fingerprint_q[slot] == c1_op_q.fingerprint;
      if (!return_valid_q[slot]) begin
        return_free_any  = 1'b1;
        return_free_slot = RETURN_SLOT_W'(slot);
      end
    end
  end

  // A hit or replay of rows that have a lookup on its way back goes back
  // behind it without rejecting anything, so packets of a flow reach the
  // cache again in arrival order. A returning lookup waits only for the
  // slots that were taken before its own. The hold is decided in C0 twice,
  // once for each way the op in C1 can end (it finishes and frees its slot,
  // or it goes back and takes one), and C1 picks the decision that matches
  // the outcome of the op ahead, which keeps the key compare off the hold.
  logic [RETURN_SLOTS-1:0] return_valid_finish;
  logic [RETURN_SLOTS-1:0] return_valid_back;
  logic [RETURN_SLOTS-1:0] return_valid_next;
  logic release_if_finish;
  logic take_if_back;
  logic [1:0] held_replay;
  logic [1:0] held_index;
  logic [1:0] c1_held_q;
  logic c1_ahead_back_q;

  assign release_if_finish = c1_valid_q && c1_kind_q != KIND_FILL && c1_op_q.returning;
  assign take_if_back = !c1_op_q.returning && return_free_any;

  always_comb begin
    return_valid_finish = return_valid_q;
    return_valid_back   = return_valid_q;
    if (release_if_finish) return_valid_finish[c1_op_q.return_slot] = 1'b0;
    if (take_if_back) return_valid_back[return_free_slot] = 1'b1;
    return_valid_next = return_valid_q;
    if (return_release) return_valid_next[c1_op_q.return_slot] = 1'b0;
    if (return_take) return_valid_next[return_free_slot] = 1'b1;
  end

  always_comb begin
    logic [RETURN_SLOTS-1:0] same_replay;
    logic [RETURN_SLOTS-1:0] same_index;
    logic [RETURN_SLOTS-1:0] replay_waits;
    logic [RETURN_SLOTS-1:0] index_waits;
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      if (take_if_back && return_free_slot == RETURN_SLOT_W'(slot)) begin
        same_replay[slot] = c1_op_q.left_row == replay_q.op.left_row &&
            c1_op_q.fingerprint == replay_q.op.fingerprint;
        same_index[slot] = c1_op_q.left_row == in_op.left_row &&
            c1_op_q.fingerprint == in_op.fingerprint;
      end else begin
        same_replay[slot] = return_row_q[slot] == replay_q.op.left_row &&
            return_fingerprint_q[slot] == replay_q.op.fingerprint;
        same_index[slot] = return_row_q[slot] == in_op.left_row &&
            return_fingerprint_q[slot] == in_op.fingerprint;
      end
    end
    // Slots each candidate waits for, then held under either outcome of C1
    replay_waits = replay_q.op.returning ? return_after_q[replay_q.op.return_slot] : same_replay;
    index_waits  = in_op.returning ? return_after_q[in_op.return_slot] : same_index;
    held_replay  = {|(replay_waits & return_valid_back), |(replay_waits & return_valid_finish)};
    held_index   = {|(index_waits & return_valid_back), |(index_waits & return_valid_finish)};
  end

  always_ff @(posedge clk) begin
    c1_held_q <= take_replay ? held_replay : held_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_ahead_back_q <= 1'b0;
    end else begin
      c1_ahead_back_q <= rematch_push;
    end
  end

  assign c1_held = c1_valid_q && c1_kind_q == KIND_HIT && c1_held_q[c1_ahead_back_q];
  assign c1_back = c1_held || c1_mismatch;
  assign return_take = rematch_push && !c1_op_q.returning && return_free_any;
  assign return_release = c1_finish && c1_op_q.returning;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= return_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (return_take) begin
      return_row_q[return_free_slot] <= c1_op_q.left_row;
      return_fingerprint_q[return_free_slot] <= c1_op_q.fingerprint;
      return_after_q[return_free_slot] <= return_same_rows;
    end
    if (return_release) begin
      for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
        return_after_q[slot][c1_op_q.return_slot] <= 1'b0;
      end
    end
  end

  // Last packet of each entry, two copies with the same writes: one read for
  // C1 and one for release notices
  logic last_write;
  pkt_id_t last_write_id;
  logic [$bits(pkt_id_t)-1:0] last_c1_raw;
  logic [$bits(pkt_id_t)-1:0] last_notice_raw;
  logic last_forward_q;
  logic [ENTRY_W-1:0] last_forward_entry_q;
  pkt_id_t last_forward_id_q;
  pkt_id_t c1_last;

  assign last_write = c1_update;
  assign last_write_id = c1_op_q.desc.id;

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(pkt_id_t))
  ) u_last_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (c1_valid_next),
      .read_addr (c1_entry_next),
      .read_data (last_c1_raw),
      .write_en  (last_write),
      .write_addr(c1_entry_q),
      .write_data(last_write_id)
  );

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(pkt_id_t))
  ) u_last_notice_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (notice_dec),
      .read_addr (notice_entry),
      .read_data (last_notice_raw),
      .write_en  (last_write),
      .write_addr(c1_entry_q),
      .write_data(last_write_id)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_forward_q <= 1'b0;
    end else begin
      last_forward_q <= last_write;
    end
  end

  always_ff @(posedge clk) begin
    last_forward_entry_q <= c1_entry_q;
    last_forward_id_q <= last_write_id;
  end

  assign c1_last = (last_forward_q && last_forward_entry_q == c1_entry_q) ?
      last_forward_id_q : pkt_id_t'(last_c1_raw);

  logic notice_last;
  pkt_id_t notice_last_id;

  // A release notice clears the last-packet bit a cycle late, after its array
  // read, so C1 checks both the new notice and the one in this stage
  assign notice_last_id = (last_forward_q && last_forward_entry_q == notice_last_entry_q) ?
      last_forward_id_q : pkt_id_t'(last_notice_raw);
  assign notice_last = notice_last_q && last_valid_q[notice_last_entry_q] &&
      notice_last_id == notice_last_id_q;

  // The expiry time is registered, so C1 needs one subtract. Idle times past
  // 2^23 units (about 2.4 hours) wrap and read as recent.
  logic [TIME_W-1:0] expiry_q;
  logic timeout_on_q;
  logic [TIME_W-1:0] idle_past_expiry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiry_q <= '0;
      timeout_on_q <= 1'b0;
    end else begin
      expiry_q <= now - flow_timeout[TIME_W-1:0];
      timeout_on_q <= flow_timeout[TIME_W-1:0] != 0;
    end
  end

  assign idle_past_expiry = expiry_q - c1_tcp.last_seen;
  assign timed_out = c1_kind_q == KIND_HIT && timeout_on_q && idle_past_expiry != 0 &&
      !idle_past_expiry[TIME_W-1] && in_flight_q[c1_entry_q] == 0;
  assign restart = timed_out || untrusted;
  assign fresh = c1_kind_q == KIND_INSTALL || restart;
  assign is_tcp = c1_op_q.desc.pkt_class == CLASS_TCP;
  assign syn = c1_op_q.desc.tcp_flags[1];
  assign seq = c1_op_q.desc.tcp_seq;
  assign seq_end = seq + 32'(c1_op_q.desc.payload_len);
  // The generation of the C1 entry comes from the ways captured in C0, so the
  // packet table write needs no read of the whole array. An install takes
  // the generation it was given in C0, and a restart in the cycle before on
  // the same entry is forwarded.
  logic [FLOW_GEN_W-1:0] c1_install_generation_q;
  logic restart_last_q;
  logic [ENTRY_W-1:0] restart_last_entry_q;
  logic [FLOW_GEN_W-1:0] restart_last_generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_last_q <= 1'b0;
    end else begin
      restart_last_q <= c1_update && restart;
    end
  end

  always_ff @(posedge clk) begin
    c1_install_generation_q <= next_generation_q;
    restart_last_entry_q <= c1_entry_q;
    restart_last_generation_q <= next_generation_q;
  end

  assign c1_generation = restart ? next_generation_q :
      c1_kind_q == KIND_INSTALL ? c1_install_generation_q :
      (restart_last_q && restart_last_entry_q == c1_entry_q) ? restart_last_generation_q :
      c1_set_generation_q[c1_entry_q[1:0]];

  always_comb begin
    tcp_next = c1_tcp;
    if (fresh) begin
      tcp_next.tcp_state = 2'd0;
    end
    tcp_next.last_seen = now;
    tcp_case = TCP_CASE_NONE;
    if (is_tcp && c1_op_q.scan) begin
      if (syn || tcp_next.tcp_state == 2'd0) begin
        tcp_case = TCP_CASE_INIT;
        tcp_next.tcp_state = 2'd1;
        tcp_next.expected = seq_end + 32'(syn);
      end else if (seq == c1_tcp.expected) begin
        tcp_case = TCP_CASE_IN_ORDER;
        tcp_next.expected = seq_end;
      end else if (seq_after(seq, c1_tcp.expected)) begin
        tcp_case = TCP_CASE_GAP;
        tcp_next.expected = seq_end;
      end else if (seq_after(seq_end, c1_tcp.expected)) begin
        tcp_case = TCP_CASE_OVERLAP;
        tcp_next.expected = seq_end;
      end else begin
        tcp_case = TCP_CASE_RETRANSMIT;
      end
    end
  end

  assign pred_valid = !fresh && last_valid_q[c1_entry_q] &&
      !(notice_dec && notice_entry == c1_entry_q && notice_id == c1_last) &&
      !(notice_last && notice_last_entry_q == c1_entry_q);

  // Lookup array write
  always_comb begin
    l_write = 1'b0;
    l_write_entry = c1_entry_q;
    l_write_key = c1_op_q.key;
    l_write_tcp = tcp_next;
    if (c1_valid_q && c1_kind_q == KIND_FILL) begin
      l_write = 1'b1;
      l_write_key = c1_fill_key_q;
      l_write_tcp = c1_fill_tcp_q;
    end else if (c1_update) begin
      l_write = 1'b1;
    end
  end

  // Outputs of C1
  assign c1_finish = c1_valid_q && (c1_kind_q == KIND_PASS || c1_update || c1_give_up);
  assign out_push = c1_finish;
  assign rematch_push = c1_back && !c1_give_up;

  always_comb begin
    out_desc = '0;
    out_desc.desc = c1_op_q.desc;
    out_desc.scan = c1_op_q.scan && !c1_shed_q;
    // A packet the scan policy already left unscanned keeps its own fate
    out_desc.overload = c1_shed_q && c1_op_q.scan;
    out_desc.overload_drop = c1_shed_q && c1_op_q.scan && c1_shed_drop_q;
    if (c1_update) begin
      out_desc.tracked = 1'b1;
      out_desc.flow = c1_record_q;
      out_desc.tcp_case = tcp_case;
      out_desc.carry_in_use = tcp_case == TCP_CASE_IN_ORDER;
      out_desc.carry_out_en = tcp_case != TCP_CASE_NONE && tcp_case != TCP_CASE_RETRANSMIT;
      out_desc.pred = c1_last;
      out_desc.pred_valid = pred_valid;
    end
    rematch_op = c1_op_q;
    if (!c1_held) begin
      rematch_op.rejects[c1_op_q.reject_count] = c1_record_q;
      rematch_op.reject_count = c1_op_q.reject_count + 1'b1;
    end
    if (return_take) begin
      rematch_op.returning   = 1'b1;
      rematch_op.return_slot = return_free_slot;
    end
    packet_write = c1_finish;
    packet_write_index = c1_op_q.desc.id.head;
    packet_write_data = '{
        tracked: c1_update,
        pkt_gen: c1_op_q.desc.id.gen,
        record: c1_record_q,
        way: c1_entry_q[1:0],
        generation: c1_generation,
        tcp: is_tcp,
        seq: seq,
        length: c1_op_q.desc.payload_len
    };
  end

  // Tag stage rows. The head op's set if it stays (for a displacement, the
  // set of the entry at the rotating position), and the set of the op
  // behind it, which becomes the head's when the head is taken.
  logic [FLOW_SET_W-1:0] stay_set;
  logic [FLOW_SET_W-1:0] copy_set [2];

  assign stay_set = (!in_result.found && in_result.place == PLACE_DISPLACE) ? (
      displace_pointer_q[3] ? in_result.right[displace_pointer_q[2:0]].record[FLOW_SET_W-1:0] :
      in_result.left[displace_pointer_q[2:0]].record[FLOW_SET_W-1:0]) :
      in_result.record[FLOW_SET_W-1:0];
  assign copy_set[0] = in_valid ? stay_set : in_next_set;
  assign copy_set[1] = in_next_set;

  // This cycle's updates of one set, in the order the flops take them
  logic c0_allocate;
  logic c1_idle_after;
  logic notice_idle_after;

  assign c0_allocate = in_take && (decision == ACT_MISS || decision == ACT_INSTALL);
  assign c1_idle_after = in_flight_q[c1_entry_q] == 0 && notice_dec && notice_entry == c1_entry_q;
  assign notice_idle_after = in_flight_q[notice_entry] == 1;

  function automatic ways_t ways_updated(input logic [FLOW_SET_W-1:0] set, input ways_t ways);
    ways_t next;
    next = ways;
    for (int way = 0; way < FLOW_WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = {set, 2'(way)};
      if (c0_allocate && c0_victim_entry == entry) begin
        next.valid[way] = 1'b1;
        next.pending[way] = decision == ACT_MISS;
        next.dirty[way] = decision == ACT_INSTALL;
        next.tag[way] = c0_record[FLOW_RECORD_W-1:FLOW_SET_W];
      end
      if (in_take && (decision == ACT_INSTALL || decision == ACT_TAKEOVER) &&
          lane_entry == entry) begin
        next.dirty[way] = 1'b1;
      end
      if (take_fill && fill_entry == entry) begin
        next.dirty[way] = 1'b0;
      end
      if (drain_done && drain_entry_q[drain_head_q] == entry) begin
        next.pending[way] = 1'b0;
      end
      if (age_free && age_entry_q == entry) begin
        next.valid[way] = 1'b0;
      end
      if (c1_update && c1_entry_q == entry) begin
        next.dirty[way] = 1'b1;
        next.idle[way]  = c1_idle_after;
      end else if (notice_dec && notice_entry == entry) begin
        next.idle[way] = notice_idle_after;
      end
      if ((set_drop_flow || set_range) && set_entry == entry) begin
        next.dirty[way] = 1'b1;
      end
      if (carry_write && carry_write_entry == entry) begin
        next.dirty[way] = 1'b1;
      end
    end
    return next;
  endfunction

  // Row read a cycle ahead. The head op takes the read port when its row
  // is in no register, as after a displacement moves on to another entry.
  logic read_valid_q;
  logic read_for_head_q;
  logic head_needs_row;
  logic head_reread;
  ways_t read_ways;
  logic behind_valid_q;
  logic [FLOW_SET_W-1:0] behind_set_q;
  ways_t behind_q;

  assign head_needs_row = in_valid && in_op.tracked &&
      (in_result.found || in_result.place != PLACE_NONE);
  assign head_reread = head_needs_row && !(tag_valid_q && tag_set_q == stay_set) &&
      !(behind_valid_q && behind_set_q == stay_set) &&
      !(read_valid_q && tag_read_set_q[READ_TAG_STAGE] == stay_set);
  assign tag_read_set[READ_TAG_STAGE] = head_reread ? stay_set : in_next_set;

  always_comb begin
    for (int way = 0; way < FLOW_WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = {tag_read_set_q[READ_TAG_STAGE], 2'(way)};
      read_ways.valid[way] = tag_read_row[READ_TAG_STAGE][way].valid;
      read_ways.tag[way] = tag_read_row[READ_TAG_STAGE][way].tag;
      read_ways.dirty[way] = dirty_q[entry];
      read_ways.pending[way] = pending_q[entry];
      read_ways.idle[way] = in_flight_q[entry] == 0;
    end
  end

  // Candidates for the head register, for each of the two sets
  ways_t head_kept;
  ways_t behind_kept;
  ways_t read_kept;
  ways_t copy_ways[2];
  logic [1:0] copy_ready;

  assign head_kept   = ways_updated(tag_set_q, head_q);
  assign behind_kept = ways_updated(behind_set_q, behind_q);
  assign read_kept   = ways_updated(tag_read_set_q[READ_TAG_STAGE], read_ways);

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      copy_ready[copy] = 1'b1;
      if (tag_valid_q && tag_set_q == copy_set[copy]) begin
        copy_ways[copy] = head_kept;
      end else if (behind_valid_q && behind_set_q == copy_set[copy]) begin
        copy_ways[copy] = behind_kept;
      end else begin
        copy_ways[copy]  = read_kept;
        copy_ready[copy] = read_valid_q && tag_read_set_q[READ_TAG_STAGE] == copy_set[copy];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_for_head_q <= 1'b0;
      tag_valid_q <= 1'b0;
      behind_valid_q <= 1'b0;
    end else begin
      read_valid_q <= !clear_active_q;
      read_for_head_q <= head_reread;
      tag_valid_q <= copy_ready[in_take];
      if (read_valid_q && !read_for_head_q) begin
        behind_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_set_q <= copy_set[in_take];
    head_q <= copy_ways[in_take];
    if (read_valid_q && !read_for_head_q) begin
      behind_set_q <= tag_read_set_q[READ_TAG_STAGE];
      behind_q <= read_kept;
    end else begin
      behind_q <= behind_kept;
    end
  end

  // Tag row writes: the clear after reset, C0's allocation from the head
  // row, or the aging sweep's free from its own row. C0 and the aging sweep
  // never write in the same cycle.
  always_comb begin
    tag_write = 1'b1;
    tag_write_set = clear_set_q;
    tag_write_row = '0;
    if (!clear_active_q) begin
      tag_write = c0_allocate || age_free;
      if (age_free) begin
        tag_write_set = age_entry_q[ENTRY_W-1:2];
        tag_write_row = age_row;
        tag_write_row[age_entry_q[1:0]].valid = 1'b0;
      end else begin
        tag_write_set = c0_set;
        for (int way = 0; way < FLOW_WAYS; way++) begin
          tag_write_row[way] = '{valid: head_q.valid[way], tag: head_q.tag[way]};
        end
        tag_write_row[c0_victim_way] = '{valid: 1'b1, tag: c0_record[FLOW_RECORD_W-1:FLOW_SET_W]};
      end
    end
  end

  // Entry flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
      pending_q <= '0;
      drop_flow_q <= '0;
      range_valid_q <= '0;
      carry_ok_q <= '0;
      last_valid_q <= '0;
      untrusted_q <= '0;
      used_q <= '0;
      next_generation_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        in_flight_q[entry] <= '0;
      end
    end else begin
      // Late writes of C0, then C0 allocation, install and fill
      if (late_valid_q) begin
        last_valid_q[late_entry_q] <= 1'b0;
        used_q[late_entry_q] <= 1'b1;
      end
      if (late_valid_q && late_fresh_q) begin
        drop_flow_q[late_entry_q] <= 1'b0;
        range_valid_q[late_entry_q] <= 1'b0;
        carry_ok_q[late_entry_q] <= 1'b0;
      end
      if (c0_allocate) begin
        pending_q[c0_victim_entry] <= decision == ACT_MISS;
        dirty_q[c0_victim_entry]   <= decision == ACT_INSTALL;
      end
      if (in_take && (decision == ACT_INSTALL || decision == ACT_TAKEOVER)) begin
        dirty_q[lane_entry] <= 1'b1;
        next_generation_q   <= next_generation_q + 1'b1;
      end
      if (take_fill) begin
        drop_flow_q[fill_entry] <= fill_record.drop_flow && !fill_error;
        range_valid_q[fill_entry] <= fill_record.range_valid && !fill_error;
        carry_ok_q[fill_entry] <= fill_record.carry_ok && !fill_error;
        untrusted_q[fill_entry] <= fill_error;
        dirty_q[fill_entry] <= 1'b0;
      end
      if (drain_done) begin
        pending_q[drain_entry_q[drain_head_q]] <= 1'b0;
      end

      // Use marks for the aging sweep
      if (age_step && age_idle) begin
        used_q[age_entry_q] <= 1'b0;
      end
      if (c1_update) begin
        used_q[c1_entry_q] <= 1'b1;
      end

      // C1 ownership
      if (c1_update) begin
        dirty_q[c1_entry_q] <= 1'b1;
        last_valid_q[c1_entry_q] <= 1'b1;
        untrusted_q[c1_entry_q] <= 1'b0;
        if (restart) begin
          drop_flow_q[c1_entry_q] <= 1'b0;
          range_valid_q[c1_entry_q] <= 1'b0;
          carry_ok_q[c1_entry_q] <= 1'b0;
          next_generation_q <= next_generation_q + 1'b1;
        end
        in_flight_q[c1_entry_q] <= in_flight_q[c1_entry_q] + 1'b1 -
            IN_FLIGHT_W'(notice_dec && notice_entry == c1_entry_q);
      end

      // Side updates
      if (notice_dec && !(c1_update && notice_entry == c1_entry_q)) begin
        in_flight_q[notice_entry] <= in_flight_q[notice_entry] - 1'b1;
      end
      if (notice_last && !(c1_update && notice_last_entry_q == c1_entry_q)) begin
        last_valid_q[notice_last_entry_q] <= 1'b0;
      end
      if (set_drop_flow) begin
        drop_flow_q[set_entry] <= 1'b1;
        dirty_q[set_entry] <= 1'b1;
      end
      if (set_range) begin
        range_valid_q[set_entry] <= 1'b1;
        dirty_q[set_entry] <= 1'b1;
      end
      if (carry_write) begin
        carry_ok_q[carry_write_entry] <= 1'b1;
        dirty_q[carry_write_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_valid_q && late_fresh_q) begin
      generation_q[late_entry_q] <= late_generation_q;
    end
    if (take_fill) begin
      generation_q[fill_entry] <= fill_record.generation;
    end
    if (c1_update && restart) begin
      generation_q[c1_entry_q] <= next_generation_q;
    end
  end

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
    count_pulse = '0;
    count_pulse[CNT_FLOW_HITS] = c1_update && c1_kind_q == KIND_HIT && !c1_op_q.parked;
    count_pulse[CNT_FLOW_MISSES] = miss_alloc;
    count_pulse[CNT_FLOW_JOINS] = in_take && decision == ACT_JOIN;
    count_pulse[CNT_FLOW_NEW] = in_take && (decision == ACT_INSTALL || decision == ACT_TAKEOVER);
    count_pulse[CNT_FLOW_STASHED] = in_take && decision == ACT_INSTALL &&
        in_result.place == PLACE_STASH;
    count_pulse[CNT_FLOW_COLLISION] = c0_collision || collisions_owed_q != 0;
    count_pulse[CNT_FLOW_SET_FULL] = set_full && !set_full_counted_q && !take_fill && !take_replay;
    count_pulse[CNT_FLOW_WRITEBACKS] = eviction || age_writeback;
    count_pulse[CNT_FLOW_AGED] = age_free;
    count_pulse[CNT_FLOW_FALSE_MATCHES] = c1_mismatch;
    count_pulse[CNT_FLOW_TIMEOUTS] = c1_update && timed_out;
    count_pulse[CNT_FLOW_READ_ERRORS] = take_fill && fill_error;
    count_pulse[CNT_FLOW_LOOKUPS] = c1_finish && c1_op_q.tracked;
    count_pulse[CNT_FLOW_OVERLOAD_FORWARD] = c1_finish && c1_shed_q && c1_op_q.scan &&
        !c1_shed_drop_q;
    count_pulse[CNT_FLOW_OVERLOAD_DROP] = c1_finish && c1_shed_q && c1_op_q.scan && c1_shed_drop_q;
    count_pulse[CNT_FLOW_TCP_INIT] = c1_update && tcp_case == TCP_CASE_INIT;
    count_pulse[CNT_FLOW_TCP_IN_ORDER] = c1_update && tcp_case == TCP_CASE_IN_ORDER;
    count_pulse[CNT_TCP_GAP] = c1_update && tcp_case == TCP_CASE_GAP;
    count_pulse[CNT_TCP_OVERLAP] = c1_update && tcp_case == TCP_CASE_OVERLAP;
    count_pulse[CNT_TCP_RETRANSMIT] = c1_update && tcp_case == TCP_CASE_RETRANSMIT;
  end

endmodule
