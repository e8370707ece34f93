// Flow tracker: ties TCP and UDP packets to their flows
//
// Each descriptor is hashed into the flow index, its record is found in the
// context cache or read from DRAM, and it leaves in flow order with its flow
// handle, TCP case and predecessor link. Carry reads, carry writes,
// completions and release notices use a side path that never waits for
// lookups, so packets in flight always drain.
module mgd_flow_tracker
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and time
    input  logic [           31:0] flow_seed          [3],
    input  logic [           31:0] flow_timeout,
    input  logic [DRAM_ADDR_W-1:0] flow_table_base,
    input  logic [           31:0] flow_sweep_interval,
    input  logic [           63:0] time_ns,
    output logic                   index_ready,

    // Overload policy at the tracker's head
    input logic overload_active,
    input logic fail_closed,

    // Parser descriptors
    input  logic      desc_valid,
    output logic      desc_ready,
    input  pkt_desc_t desc,
    input  logic      desc_scan,

    // Flow descriptors to the dispatcher
    output logic       flow_desc_valid,
    input  logic       flow_desc_ready,
    output flow_desc_t flow_desc,

    // Carry read for a flow that moves to another slice
    input  logic         carry_read_valid,
    output logic         carry_read_ready,
    input  flow_handle_t carry_read_flow,
    input  pkt_id_t      carry_read_id,
    output logic         carry_resp_valid,
    output pkt_id_t      carry_resp_id,
    output carry_t       carry_resp,

    // Carry writes from the slices, and their acknowledge
    input  logic         [SLICES-1:0] carry_write_valid,
    input  pkt_id_t                   carry_write_id   [SLICES],
    input  job_tag_t                  carry_write_tag  [SLICES],
    input  carry_t                    carry_write      [SLICES],
    output logic                      carry_ack_valid,
    output pkt_id_t                   carry_ack_id,
    output job_tag_t                  carry_ack_tag,
    output flow_handle_t              carry_ack_flow,

    // Completions and their results
    input  logic             completion_valid,
    output logic             completion_ready,
    input  flow_completion_t completion,
    output logic             result_valid,
    output flow_result_t     result,

    // Release notices
    input logic    notice_valid,
    input pkt_id_t notice_id,

    // DRAM AXI4 master
    output logic [    DRAM_ID_W-1:0] dram_awid,
    output logic [  DRAM_ADDR_W-1:0] dram_awaddr,
    output logic [              7:0] dram_awlen,
    output logic [              2:0] dram_awsize,
    output logic [              1:0] dram_awburst,
    output logic                     dram_awvalid,
    input  logic                     dram_awready,
    output logic [  DRAM_DATA_W-1:0] dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] dram_wstrb,
    output logic                     dram_wlast,
    output logic                     dram_wvalid,
    input  logic                     dram_wready,
    input  logic [    DRAM_ID_W-1:0] dram_bid,
    input  logic [              1:0] dram_bresp,
    input  logic                     dram_bvalid,
    output logic                     dram_bready,
    output logic [    DRAM_ID_W-1:0] dram_arid,
    output logic [  DRAM_ADDR_W-1:0] dram_araddr,
    output logic [              7:0] dram_arlen,
    output logic [              2:0] dram_arsize,
    output logic [              1:0] dram_arburst,
    output logic                     dram_arvalid,
    input  logic                     dram_arready,
    input  logic [    DRAM_ID_W-1:0] dram_rid,
    input  logic [  DRAM_DATA_W-1:0] dram_rdata,
    input  logic [              1:0] dram_rresp,
    input  logic                     dram_rlast,
    input  logic                     dram_rvalid,
    output logic                     dram_rready,

    // Counter pulses, one bit per counter index
    output logic [COUNTERS-1:0] count_pulse
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Hashes
  logic hash_valid;
  logic hash_ready;
  flow_op_t hash_op;
  logic hash_in_ready;

  mgd_flow_hash u_hash (
      .clk      (clk),
      .rst_n    (rst_n),
      .flow_seed(flow_seed),
      .in_valid (desc_valid && index_ready),
      .in_ready (hash_in_ready),
      .in_desc  (desc),
      .in_scan  (desc_scan),
      .out_valid(hash_valid),
      .out_ready(hash_ready),
      .out_op   (hash_op)
  );

  assign desc_ready = hash_in_ready && index_ready;

  // Return slots. A lookup enters from the hash stage only while it can be
  // given a slot, and lookups coming back from their slots go first.
  logic rematch_push;
  flow_op_t rematch_op;
  logic admit;
  logic admit_credit;
  logic [SLOT_W-1:0] admit_slot;
  flow_op_t admit_op;
  logic reentry_valid;
  logic reentry_take;
  flow_op_t reentry_op;
  logic [SLOT_W-1:0] i1_slot;
  logic [RETURN_SLOTS-1:0] i1_before;
  logic [RETURN_SLOTS-1:0] slot_freed;
  logic [RETURN_SLOTS-1:0] head_before;
  logic index_hold;
  logic index_hold_wait;
  logic c1_held;
  logic hold_take;
  logic take_replay;
  flow_op_t replay_op;
  logic c1_valid;
  kind_e c1_kind;
  flow_op_t c1_op;
  logic c1_mismatch;
  logic c1_finish;
  logic pool_give_back;
  logic [FLOW_RECORD_W-1:0] pool_give_back_record;
  logic index_in_valid;
  logic index_in_ready;
  flow_op_t index_in_op;
  logic index_out_valid;
  flow_op_t index_out_op;
  /* verilator lint_off UNUSEDSIGNAL */  // the cache pushes only with room, by count
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // The skid keeps the cache stage's stall off the hash and slot readies
  logic skid_in_valid;
  logic skid_in_ready;
  flow_op_t skid_in_op;
  logic [$bits(flow_op_t)-1:0] skid_out;

  mgd_skid #(
      .WIDTH($bits(flow_op_t))
  ) u_index_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_op),
      .out_valid(index_in_valid),
      .out_ready(index_in_ready),
      .out_data (skid_out)
  );

  assign index_in_op = flow_op_t'(skid_out);
  assign hash_ready = admit;

  mgd_flow_returns u_returns (
      .clk            (clk),
      .rst_n          (rst_n),
      .admit_op       (admit_op),
      .admit          (admit),
      .admit_credit   (admit_credit),
      .admit_slot     (admit_slot),
      .reentry_valid  (reentry_valid),
      .reentry_take   (reentry_take),
      .reentry_op     (reentry_op),
      .i1_slot        (i1_slot),
      .i1_before      (i1_before),
      .slot_freed_q   (slot_freed),
      .head_valid     (index_out_valid),
      .head_op        (index_out_op),
      .head_before    (head_before),
      .replay_op      (replay_op),
      .take_replay    (take_replay),
      .hold_take      (hold_take),
      .index_hold     (index_hold),
      .index_hold_wait(index_hold_wait),
      .c1_valid_q     (c1_valid),
      .c1_kind_q      (c1_kind),
      .c1_op_q        (c1_op),
      .c1_mismatch    (c1_mismatch),
      .c1_finish      (c1_finish),
      .rematch_push   (rematch_push),
      .rematch_op     (rematch_op),
      .c1_held        (c1_held)
  );

  // Index
  index_result_t index_out_result;
  logic index_next_valid;
  logic carry_read_take;
  logic [FLOW_SET_W-1:0] index_next_set;
  logic index_queued_valid;
  logic [FLOW_SET_W-1:0] index_queued_set;
  logic [3:0] displace_slot;
  logic index_take;
  index_write_t index_write;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  logic [FLOW_STASH-1:0] stash_used;
  /* verilator lint_on UNUSEDSIGNAL */

  // Table sweep
  logic sweep_probe;
  logic sweep_free;
  logic sweep_right;
  logic [FLOW_ROW_W-1:0] sweep_row;
  logic [2:0] sweep_slot;
  logic sweep_busy;
  logic sweep_probe_done;
  index_entry_t sweep_entry;
  logic sweep_free_done;
  logic sweep_freed;
  logic sweep_query_valid;
  logic [FLOW_RECORD_W-1:0] sweep_writeback_query;
  logic sweep_writeback_busy;

  // Ingress opens once the index rows and the cache's tag rows are cleared
  logic index_cleared;
  logic cache_ready;

  assign index_ready = index_cleared && cache_ready;

  mgd_flow_index u_index (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready           (index_cleared),
      .in_valid        (index_in_valid),
      .in_ready        (index_in_ready),
      .in_op           (index_in_op),
      .out_valid       (index_out_valid),
      .out_op          (index_out_op),
      .out_result      (index_out_result),
      .out_before      (head_before),
      .out_take        (index_take),
      .i1_slot         (i1_slot),
      .i1_before       (i1_before),
      .slot_freed      (slot_freed),
      .give_back       (pool_give_back),
      .give_back_record(pool_give_back_record),
      .next_valid      (index_next_valid),
      .next_set        (index_next_set),
      .queued_valid    (index_queued_valid),
      .queued_set      (index_queued_set),
      .displace_slot   (displace_slot),
      .write           (index_write),
      .stash_used      (stash_used),
      .sweep_probe     (sweep_probe),
      .sweep_free      (sweep_free),
      .sweep_right     (sweep_right),
      .sweep_row       (sweep_row),
      .sweep_slot      (sweep_slot),
      .sweep_busy      (sweep_busy),
      .sweep_probe_done(sweep_probe_done),
      .sweep_entry     (sweep_entry),
      .sweep_free_done (sweep_free_done),
      .sweep_freed     (sweep_freed)
  );

  // DRAM side
  logic miss_free;
  logic [MISS_W-1:0] miss_free_index;
  logic [MISS_W-1:0] miss_of_record;
  logic miss_alloc;
  logic [FLOW_RECORD_W-1:0] miss_alloc_record;
  logic [ENTRY_W-1:0] miss_alloc_entry;
  logic miss_release;
  logic [MISS_W-1:0] miss_release_index;
  logic fill_valid;
  logic fill_error;
  logic fill_stale;
  logic write_error;
  logic [MISS_W-1:0] fill_miss;
  logic [ENTRY_W-1:0] fill_entry;
  flow_record_t fill_record;
  logic fill_take;
  logic writeback_free;
  logic writeback_reserve;
  logic [FLOW_RECORD_W-1:0] writeback_record;
  logic writeback_data_valid;
  flow_record_t writeback_data;
  logic [FLOW_RECORD_W-1:0] busy_query;
  logic busy_result;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  logic [MISS_W:0] misses_open;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_flow_dram u_dram (
      .clk                 (clk),
      .rst_n               (rst_n),
      .table_base          (flow_table_base),
      .miss_free           (miss_free),
      .miss_free_index     (miss_free_index),
      .miss_query          (miss_alloc_record),
      .miss_of_record      (miss_of_record),
      .miss_alloc          (miss_alloc),
      .miss_alloc_record   (miss_alloc_record),
      .miss_alloc_entry    (miss_alloc_entry),
      .miss_release        (miss_release),
      .miss_release_index  (miss_release_index),
      .fill_valid          (fill_valid),
      .fill_error          (fill_error),
      .fill_stale          (fill_stale),
      .fill_miss           (fill_miss),
      .fill_entry          (fill_entry),
      .fill_record         (fill_record),
      .fill_take           (fill_take),
      .writeback_free      (writeback_free),
      .writeback_reserve   (writeback_reserve),
      .writeback_record    (writeback_record),
      .writeback_data_valid(writeback_data_valid),
      .writeback_data      (writeback_data),
      .busy_query          (busy_query),
      .busy_result         (busy_result),
      .sweep_query         (sweep_writeback_query),
      .sweep_busy          (sweep_writeback_busy),
      .misses_open         (misses_open),
      .write_error         (write_error),
      .dram_awid           (dram_awid),
      .dram_awaddr         (dram_awaddr),
      .dram_awlen          (dram_awlen),
      .dram_awsize         (dram_awsize),
      .dram_awburst        (dram_awburst),
      .dram_awvalid        (dram_awvalid),
      .dram_awready        (dram_awready),
      .dram_wdata          (dram_wdata),
      .dram_wstrb          (dram_wstrb),
      .dram_wlast          (dram_wlast),
      .dram_wvalid         (dram_wvalid),
      .dram_wready         (dram_wready),
      .dram_bid            (dram_bid),
      .dram_bresp          (dram_bresp),
      .dram_bvalid         (dram_bvalid),
      .dram_bready         (dram_bready),
      .dram_arid           (dram_arid),
      .dram_araddr         (dram_araddr),
      .dram_arlen          (dram_arlen),
      .dram_arsize         (dram_arsize),
      .dram_arburst        (dram_arburst),
      .dram_arvalid        (dram_arvalid),
      .dram_arready        (dram_arready),
      .dram_rid            (dram_rid),
      .dram_rdata          (dram_rdata),
      .dram_rresp          (dram_rresp),
      .dram_rlast          (dram_rlast),
      .dram_rvalid         (dram_rvalid),
      .dram_rready         (dram_rready)
  );

  // Output queue
  logic out_push;
  flow_desc_t out_desc;
  logic [$bits(flow_desc_t)-1:0] out_raw;
  logic [QUEUE_COUNT_W-1:0] out_count;

  mgd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(flow_desc_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_desc),
      .out_valid(flow_desc_valid),
      .out_ready(flow_desc_ready),
      .out_data (out_raw),
      .count    (out_count)
  );

  assign flow_desc = flow_desc_t'(out_raw);

  // Context cache
  logic packet_write;
  logic [CELL_W-1:0] packet_write_index;
  packet_entry_t packet_write_data;
  logic notice_dec;
  logic [ENTRY_W-1:0] notice_entry;
  pkt_id_t notice_dec_id;
  logic [ENTRY_W-1:0] completion_entry;
  logic completion_drop_flow;
  logic completion_range_valid;
  logic [FLOW_GEN_W-1:0] completion_generation;
  logic range_read;
  logic [ENTRY_W-1:0] range_read_entry;
  flow_range_t range_read_data;
  logic set_drop_flow;
  logic set_range;
  logic [ENTRY_W-1:0] set_entry;
  flow_range_t set_range_data;
  logic [FLOW_RECORD_W-1:0] carry_lookup_record;
  logic carry_lookup_hit;
  logic [ENTRY_W-1:0] carry_lookup_entry;
  logic carry_read;
  logic [ENTRY_W-1:0] carry_read_entry;
  carry_t carry_read_data;
  logic carry_read_ok;
  logic carry_write_side;
  logic side_carry_write;
  logic side_carry_read;
  logic side_range_read;
  logic side_range_write;
  logic [ENTRY_W-1:0] carry_write_entry;
  carry_t carry_write_data;
  logic [COUNTERS-1:0] cache_count;
  logic [COUNTERS-1:0] side_count;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  logic [SLICES-1:0] carry_overrun;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sweep_cached;

  mgd_flow_cache u_cache (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .time_ns               (time_ns),
      .flow_timeout          (flow_timeout),
      .in_valid              (index_out_valid),
      .in_op                 (index_out_op),
      .in_result             (index_out_result),
      .in_next_valid         (index_next_valid),
      .in_next_set           (index_next_set),
      .in_queued_valid       (index_queued_valid),
      .in_queued_set         (index_queued_set),
      .in_take               (index_take),
      .index_write           (index_write),
      .displace_slot         (displace_slot),
      .miss_free             (miss_free),
      .miss_free_index       (miss_free_index),
      .miss_of_record        (miss_of_record),
      .miss_alloc            (miss_alloc),
      .miss_alloc_record     (miss_alloc_record),
      .miss_alloc_entry      (miss_alloc_entry),
      .miss_release          (miss_release),
      .miss_release_index    (miss_release_index),
      .fill_valid            (fill_valid),
      .fill_error            (fill_error),
      .fill_miss             (fill_miss),
      .fill_entry            (fill_entry),
      .fill_record           (fill_record),
      .fill_take             (fill_take),
      .writeback_free        (writeback_free),
      .writeback_reserve     (writeback_reserve),
      .writeback_record      (writeback_record),
      .writeback_data_valid  (writeback_data_valid),
      .writeback_data        (writeback_data),
      .busy_query            (busy_query),
      .busy_result           (busy_result),
      .out_room              (out_count <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2)),
      .out_push              (out_push),
      .out_desc              (out_desc),
      .rematch_push          (rematch_push),
      .rematch_op            (rematch_op),
      .index_hold            (index_hold),
      .index_hold_wait       (index_hold_wait),
      .c1_held               (c1_held),
      .hold_take             (hold_take),
      .take_parked           (take_replay),
      .replay_op             (replay_op),
      .c1_valid_q            (c1_valid),
      .c1_kind_q             (c1_kind),
      .c1_op_q               (c1_op),
      .c1_mismatch           (c1_mismatch),
      .c1_finish             (c1_finish),
      .pool_give_back        (pool_give_back),
      .pool_give_back_record (pool_give_back_record),
      .packet_write          (packet_write),
      .packet_write_index    (packet_write_index),
      .packet_write_data     (packet_write_data),
      .notice_dec            (notice_dec),
      .notice_entry          (notice_entry),
      .notice_id             (notice_dec_id),
      .completion_entry      (completion_entry),
      .completion_drop_flow  (completion_drop_flow),
      .completion_range_valid(completion_range_valid),
      .completion_generation (completion_generation),
      .range_read            (range_read),
      .range_read_entry      (range_read_entry),
      .range_read_data       (range_read_data),
      .set_drop_flow         (set_drop_flow),
      .set_range             (set_range),
      .set_entry             (set_entry),
      .set_range_data        (set_range_data),
      .carry_lookup_record   (carry_lookup_record),
      .carry_lookup_hit      (carry_lookup_hit),
      .carry_lookup_entry    (carry_lookup_entry),
      .carry_read            (carry_read),
      .carry_read_entry      (carry_read_entry),
      .carry_read_data       (carry_read_data),
      .carry_read_ok         (carry_read_ok),
      .carry_write           (carry_write_side),
      .side_carry_write      (side_carry_write),
      .side_carry_read       (side_carry_read),
      .side_range_read       (side_range_read),
      .side_range_write      (side_range_write),
      .carry_write_entry     (carry_write_entry),
      .carry_write_data      (carry_write_data),
      .carry_lookahead_valid (carry_read_take),
      .carry_lookahead_set   (carry_read_flow[FLOW_SET_W-1:0]),
      .sweep_query_valid     (sweep_query_valid),
      .sweep_query           (sweep_writeback_query),
      .sweep_cached          (sweep_cached),
      .overload_active       (overload_active),
      .fail_closed           (fail_closed),
      .ready                 (cache_ready),
      .count_pulse           (cache_count)
  );

  mgd_flow_sweep u_sweep (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (index_ready),
      .flow_timeout       (flow_timeout),
      .flow_sweep_interval(flow_sweep_interval),
      .time_ns            (time_ns),
      .seen_valid         (out_push && out_desc.tracked),
      .seen_record        (out_desc.flow),
      .cached             (sweep_cached),
      .query_valid        (sweep_query_valid),
      .writeback_query    (sweep_writeback_query),
      .writeback_busy     (sweep_writeback_busy),
      .probe              (sweep_probe),
      .free               (sweep_free),
      .right              (sweep_right),
      .row                (sweep_row),
      .slot               (sweep_slot),
      .busy               (sweep_busy),
      .probe_done         (sweep_probe_done),
      .entry              (sweep_entry),
      .free_done          (sweep_free_done)
  );

  // Side path. Its carry read also reads the cache's tag rows a cycle ahead.
  assign carry_read_take = carry_read_valid && carry_read_ready;

  mgd_flow_side u_side (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .carry_read_valid      (carry_read_valid),
      .carry_read_ready      (carry_read_ready),
      .carry_read_flow       (carry_read_flow),
      .carry_read_id         (carry_read_id),
      .carry_resp_valid      (carry_resp_valid),
      .carry_resp_id         (carry_resp_id),
      .carry_resp            (carry_resp),
      .carry_write_valid     (carry_write_valid),
      .carry_write_id        (carry_write_id),
      .carry_write_tag       (carry_write_tag),
      .carry_write_in        (carry_write),
      .carry_ack_valid       (carry_ack_valid),
      .carry_ack_id          (carry_ack_id),
      .carry_ack_tag         (carry_ack_tag),
      .carry_ack_flow        (carry_ack_flow),
      .carry_overrun         (carry_overrun),
      .completion_valid      (completion_valid),
      .completion_ready      (completion_ready),
      .completion            (completion),
      .result_valid          (result_valid),
      .result                (result),
      .notice_valid          (notice_valid),
      .notice_id             (notice_id),
      .packet_write          (packet_write),
      .packet_write_index    (packet_write_index),
      .packet_write_data     (packet_write_data),
      .notice_dec            (notice_dec),
      .notice_entry          (notice_entry),
      .notice_dec_id         (notice_dec_id),
      .completion_entry      (completion_entry),
      .completion_drop_flow  (completion_drop_flow),
      .completion_range_valid(completion_range_valid),
      .completion_generation (completion_generation),
      .range_read            (range_read),
      .range_read_entry      (range_read_entry),
      .range_read_data       (range_read_data),
      .set_drop_flow         (set_drop_flow),
      .set_range             (set_range),
      .set_entry             (set_entry),
      .set_range_data        (set_range_data),
      .carry_lookup_record   (carry_lookup_record),
      .carry_lookup_hit      (carry_lookup_hit),
      .carry_lookup_entry    (carry_lookup_entry),
      .carry_read            (carry_read),
      .carry_read_entry      (carry_read_entry),
      .carry_read_data       (carry_read_data),
      .carry_read_ok         (carry_read_ok),
      .carry_write           (carry_write_side),
      .side_carry_write      (side_carry_write),
      .side_carry_read       (side_carry_read),
      .side_range_read       (side_range_read),
      .side_range_write      (side_range_write),
      .carry_write_entry     (carry_write_entry),
      .carry_write_data      (carry_write_data),
      .count_pulse           (side_count)
  );

  // Pick of the skid input and the counter pulses, one cycle after their
  // events
  mgd_flow_glue u_glue (
      .clk          (clk),
      .rst_n        (rst_n),
      .hash_valid   (hash_valid),
      .hash_op      (hash_op),
      .admit_credit (admit_credit),
      .admit_slot   (admit_slot),
      .reentry_valid(reentry_valid),
      .reentry_op   (reentry_op),
      .skid_in_ready(skid_in_ready),
      .skid_in_valid(skid_in_valid),
      .skid_in_op   (skid_in_op),
      .admit_op     (admit_op),
      .admit        (admit),
      .reentry_take (reentry_take),
      .cache_count  (cache_count),
      .side_count   (side_count),
      .write_error  (write_error),
      .sweep_freed  (sweep_freed),
      .fill_take    (fill_take),
      .fill_stale   (fill_stale),
      .count_pulse  (count_pulse)
  );

endmodule
