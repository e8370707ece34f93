// Flow tracker internal types
package mgd_flow_pkg;
  import mgd_pkg::*;

  localparam int unsigned ENTRIES = FLOW_SETS * FLOW_WAYS;
  localparam int unsigned ENTRY_W = FLOW_SET_W + 2;
  localparam int unsigned TAG_W = FLOW_RECORD_W - FLOW_SET_W;
  localparam int unsigned INDEX_ENTRY_W = 1 + FLOW_FINGERPRINT_W + FLOW_RECORD_W;
  localparam int unsigned INDEX_ROW_W = FLOW_ROW_ENTRIES * INDEX_ENTRY_W;
  localparam int unsigned STASH_W = $clog2(FLOW_STASH);
  localparam int unsigned MISS_W = $clog2(FLOW_MISSES);
  localparam int unsigned PARK_SLOTS = 64;
  localparam int unsigned PARK_W = $clog2(PARK_SLOTS);
  localparam int unsigned REJECTS = 3;
  // Every admitted lookup owns a return slot until it leaves, so this is also
  // the number of lookups the tracker admits at once
  localparam int unsigned RETURN_SLOTS = 64;
  localparam int unsigned SLOT_W = $clog2(RETURN_SLOTS);
  localparam int unsigned IN_FLIGHT_W = CELL_W + 1;
  localparam int unsigned KEY_WORDS = 10;
  localparam int unsigned DIGEST_WORDS = 4;
  localparam int unsigned TIME_W = 24;
  localparam int unsigned TIME_SHIFT = 20;
  localparam int unsigned CARRY_W = $bits(carry_t);
  // Records given back by the table sweep wait here until a new flow takes
  // them. The sweep frees nothing while the list is full.
  localparam int unsigned FREE_LIST = 128;
  // A sweep lock gives up after this many cycles with an op of its row in I2
  localparam int unsigned LOCK_WAIT_CYCLES = 16;
  // The tiny testbench build ages every 4 cycles, so its tests meet the sweep
  // under traffic
`ifdef MGD_FLOW_TINY
  localparam int unsigned AGE_STEP_CYCLES = 4;
`else
  localparam int unsigned AGE_STEP_CYCLES = 64;
`endif

  typedef struct packed {
    logic [127:0] addresses;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic ipv6;
    logic udp;
  } flow_key_t;

  typedef struct packed {
    logic valid;
    logic [FLOW_FINGERPRINT_W-1:0] fingerprint;
    logic [FLOW_RECORD_W-1:0] record;
  } index_entry_t;

  typedef index_entry_t [FLOW_ROW_ENTRIES-1:0] index_row_t;

  typedef struct packed {
    logic valid;
    logic [FLOW_FINGERPRINT_W-1:0] fingerprint;
    logic [FLOW_ROW_W-1:0] left_row;
    logic [FLOW_ROW_W-1:0] right_row;
    logic [FLOW_RECORD_W-1:0] record;
  } stash_entry_t;

  // TCP part of a context: written by every lookup
  typedef struct packed {
    logic [1:0] tcp_state;
    logic [31:0] expected;
    logic [TIME_W-1:0] last_seen;
  } flow_tcp_t;

  // Dropped range [start, stop), stop being the first sequence number past it
  typedef struct packed {
    logic [31:0] start;
    logic [31:0] stop;
  } flow_range_t;

  // DRAM record, two 256-bit beats, low beat first
  typedef struct packed {
    logic [511-$bits(flow_key_t)-$bits(flow_tcp_t)-$bits(flow_range_t)-CARRY_W-FLOW_GEN_W-4:0] zero;
    carry_t carry;
    flow_range_t range;
    logic [FLOW_GEN_W-1:0] generation;
    logic carry_ok;
    logic range_valid;
    logic drop_flow;
    logic spare;
    flow_tcp_t tcp;
    flow_key_t key;
  } flow_record_t;

  // Where a new flow goes in the index
  typedef enum logic [1:0] {
    PLACE_ROW = 2'd0,
    PLACE_STASH = 2'd1,
    PLACE_DISPLACE = 2'd2,
    PLACE_NONE = 2'd3
  } place_e;

  // A lookup on its way through the tracker
  typedef struct packed {
    pkt_desc_t desc;
    logic scan;
    logic tracked;
    flow_key_t key;
    logic [FLOW_ROW_W-1:0] left_row;
    logic [FLOW_ROW_W-1:0] right_row;
    logic [FLOW_FINGERPRINT_W-1:0] fingerprint;
    logic [1:0] reject_count;
    logic [REJECTS-1:0][FLOW_RECORD_W-1:0] rejects;
    logic [SLOT_W-1:0] slot;
    logic parked;
  } flow_op_t;

  // Index result that travels with the op to the cache stage
  typedef struct packed {
    logic found;
    logic more;
    logic [FLOW_RECORD_W-1:0] record;
    place_e place;
    logic place_right;
    logic [2:0] place_slot;
    logic [STASH_W-1:0] stash_slot;
    index_row_t left;
    index_row_t right;
  } index_result_t;

  // Index write from the cache stage
  typedef struct packed {
    logic row_valid;
    logic right;
    logic [FLOW_ROW_W-1:0] row;
    index_row_t data;
    logic stash_valid;
    logic [STASH_W-1:0] stash_slot;
    stash_entry_t stash;
  } index_write_t;

  // Tag row of the context cache: valid bit and tag of each way of a set
  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
  } way_tag_t;

  typedef way_tag_t [FLOW_WAYS-1:0] tag_row_t;

  // Four ways of one set as the miss decision reads them
  typedef struct packed {
    logic [FLOW_WAYS-1:0] valid;
    logic [FLOW_WAYS-1:0] dirty;
    logic [FLOW_WAYS-1:0] pending;
    logic [FLOW_WAYS-1:0] idle;
    logic [FLOW_WAYS-1:0][TAG_W-1:0] tag;
  } set_ways_t;

  // What an op in the cache's C1 stage does
  typedef enum logic [1:0] {
    KIND_PASS,
    KIND_HIT,
    KIND_INSTALL,
    KIND_FILL
  } kind_e;

  // What C0 does with the op at the head of the index lane
  typedef enum logic [3:0] {
    ACT_WAIT,
    ACT_PASS,
    ACT_HIT,
    ACT_JOIN,
    ACT_MISS,
    ACT_INSTALL,
    ACT_TAKEOVER,
    ACT_ROTATE,
    ACT_SHED,
    ACT_HOLD
  } decision_e;

  // A lookup parked on an open miss
  typedef struct packed {
    flow_op_t op;
    logic [FLOW_RECORD_W-1:0] record;
    logic [ENTRY_W-1:0] entry;
  } parked_t;

  // Packet table: what the side path needs to find a packet's entry
  typedef struct packed {
    logic tracked;
    logic [PKT_GEN_W-1:0] pkt_gen;
    logic [FLOW_RECORD_W-1:0] record;
    logic [1:0] way;
    logic [FLOW_GEN_W-1:0] generation;
    logic tcp;
    logic [31:0] seq;
    logic [PKT_LEN_W-1:0] length;
  } packet_entry_t;

  // Serial-number compare, a after b
  function automatic logic seq_after(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return (difference != 0) && !difference[31];
  endfunction

endpackage
