// Mangalia-DPI shared types, parameters and table geometry
/* verilator lint_off UNUSEDPARAM */  // shared constants, each build uses a subset
package mgd_pkg;

  // Build configuration
`ifdef MGD_CFG_PNR
`ifdef MGD_SLICES
  // Top-level tests run the small tables with the full slice count
  localparam int unsigned SLICES = `MGD_SLICES;
`else
  localparam int unsigned SLICES = 2;
`endif
  localparam int unsigned SIG_ID_W = 10;
  localparam int unsigned STATE_W = 15;
  localparam int unsigned CHUNK_ADDR_W = 12;
  localparam int unsigned SHORT2_ADDR_W = 10;
  localparam int unsigned SHORT3_ADDR_W = 10;
  localparam int unsigned PAIR_ADDR_W = 13;
  localparam int unsigned PAIR_KEYS = 5120;
  localparam int unsigned RANGE_ADDR_W = 12;
  localparam int unsigned OUTPUT_ADDR_W = 13;
  localparam int unsigned SUFFIX1_ADDR_W = 11;
  localparam int unsigned SUFFIX2_ADDR_W = 10;
  localparam int unsigned SUFFIX3_ADDR_W = 10;
  localparam int unsigned STATE_LIST_ADDR_W = 12;
  localparam int unsigned SUFFIX1_LIST_ADDR_W = 11;
  localparam int unsigned SUFFIX2_LIST_ADDR_W = 10;
  localparam int unsigned SUFFIX3_LIST_ADDR_W = 10;
  localparam logic [7:0] CONFIG_ID = 8'h01;
`else
  localparam int unsigned SLICES = 10;
  localparam int unsigned SIG_ID_W = 13;
  localparam int unsigned STATE_W = 18;
  localparam int unsigned CHUNK_ADDR_W = 15;
  localparam int unsigned SHORT2_ADDR_W = 13;
  localparam int unsigned SHORT3_ADDR_W = 13;
  localparam int unsigned PAIR_ADDR_W = 16;
  localparam int unsigned PAIR_KEYS = 40960;
  localparam int unsigned RANGE_ADDR_W = 15;
  localparam int unsigned OUTPUT_ADDR_W = 16;
  localparam int unsigned SUFFIX1_ADDR_W = 14;
  localparam int unsigned SUFFIX2_ADDR_W = 13;
  localparam int unsigned SUFFIX3_ADDR_W = 13;
  localparam int unsigned STATE_LIST_ADDR_W = 15;
  localparam int unsigned SUFFIX1_LIST_ADDR_W = 14;
  localparam int unsigned SUFFIX2_LIST_ADDR_W = 13;
  localparam int unsigned SUFFIX3_LIST_ADDR_W = 13;
  localparam logic [7:0] CONFIG_ID = 8'h00;
`endif

  localparam int unsigned SIGNATURES = 1 << SIG_ID_W;
  localparam int unsigned SLICE_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  // Stream interfaces
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned PORTS = 1 << PORT_W;
  localparam int unsigned MAX_PKT_BYTES = 9216;
  localparam int unsigned MIN_PKT_BYTES = 60;
  localparam int unsigned PKT_LEN_W = 14;
  localparam int unsigned PARSE_WINDOW_BYTES = 256;

  localparam int unsigned DRAM_DATA_W = 256;
  localparam int unsigned DRAM_ADDR_W = 40;
  localparam int unsigned DRAM_ID_W = 5;
  localparam int unsigned HOST_DATA_W = 128;
  localparam int unsigned HOST_ADDR_W = 64;
  localparam int unsigned HOST_ID_W = 4;
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;

  // Packet buffer
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_CELLS = 1024;
  localparam int unsigned BANK_CELL_W = $clog2(BANK_CELLS);
  localparam int unsigned CELLS = BANKS * BANK_CELLS;
  localparam int unsigned CELL_W = BANK_W + BANK_CELL_W;
  localparam int unsigned PKT_GEN_W = 16;  // stale links match only after 65,536 reuses
  localparam int unsigned MAX_PKT_CELLS = (MAX_PKT_BYTES + CELL_BYTES - 1) / CELL_BYTES;

  // Scan engine geometry
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned CARRY_BYTES = 3;
  localparam int unsigned CARRY_COUNT_W = 2;
  localparam int unsigned SHORT1_ADDR_W = 8;

  // Matching table capacities, per lane and epoch. Every table is addressed
  // by a power of two of items. The pair detector stops at PAIR_KEYS, and the
  // three suffix detectors together at SUFFIX_KEYS, because the compiler
  // rejects a set past these counts.
  localparam int unsigned STATES = 1 << STATE_W;
  localparam int unsigned CHUNKS = 1 << CHUNK_ADDR_W;
  localparam int unsigned SHORT2_ITEMS = 1 << SHORT2_ADDR_W;
  localparam int unsigned SHORT3_ITEMS = 1 << SHORT3_ADDR_W;
  localparam int unsigned PAIR_ITEMS = 1 << PAIR_ADDR_W;
  localparam int unsigned RANGES = 1 << RANGE_ADDR_W;
  localparam int unsigned OUTPUT_ITEMS = 1 << OUTPUT_ADDR_W;
  localparam int unsigned SUFFIX1_ITEMS = 1 << SUFFIX1_ADDR_W;
  localparam int unsigned SUFFIX2_ITEMS = 1 << SUFFIX2_ADDR_W;
  localparam int unsigned SUFFIX3_ITEMS = 1 << SUFFIX3_ADDR_W;
  localparam int unsigned SUFFIX_KEYS = SUFFIX1_ITEMS + SUFFIX2_ITEMS + SUFFIX3_ITEMS;
  localparam int unsigned STATE_LIST_ENTRIES = 1 << STATE_LIST_ADDR_W;
  localparam int unsigned SUFFIX1_LIST_ENTRIES = 1 << SUFFIX1_LIST_ADDR_W;
  localparam int unsigned SUFFIX2_LIST_ENTRIES = 1 << SUFFIX2_LIST_ADDR_W;
  localparam int unsigned SUFFIX3_LIST_ENTRIES = 1 << SUFFIX3_LIST_ADDR_W;
  localparam int unsigned LIST_ENTRIES = STATE_LIST_ENTRIES + SUFFIX1_LIST_ENTRIES +
      SUFFIX2_LIST_ENTRIES + SUFFIX3_LIST_ENTRIES;

  // Fixed widths of the step and of the output lists
  localparam int unsigned RANGES_PER_KEY = 16;
  localparam int unsigned RANGE_COUNT_W = $clog2(RANGES_PER_KEY + 1);
  localparam int unsigned STATE_LIST_MAX = 8;
  localparam int unsigned STATE_LIST_COUNT_W = $clog2(STATE_LIST_MAX + 1);
  localparam int unsigned SUFFIX_LIST_MAX = 4;
  localparam int unsigned SUFFIX_LIST_COUNT_W = $clog2(SUFFIX_LIST_MAX + 1);
  localparam int unsigned SUFFIX_LIST_ADDR_W = SUFFIX1_LIST_ADDR_W;

  // A suffix key holds the state and the short ID of the suffix bytes, which
  // is the byte itself for one byte and the short detector address otherwise
  localparam int unsigned SHORT_ID_W = (SHORT3_ADDR_W > SHORT2_ADDR_W) ?
      SHORT3_ADDR_W : SHORT2_ADDR_W;
  localparam int unsigned PAIR_KEY_W = 2 * CHUNK_ADDR_W;
  localparam int unsigned SUFFIX_KEY_W = STATE_W + SHORT_ID_W;

  // TriBiCa lookup geometry: upper levels resolve two address bits each,
  // the low node resolves the remaining three or four bits by tag compare
  localparam int unsigned TRIBICA_LEVEL_BITS = 2;
  localparam int unsigned TRIBICA_ENTRY_W = 1 + TRIBICA_LEVEL_BITS;
  localparam int unsigned TRIBICA_TAG_W = 16;
  localparam int unsigned TRIBICA_SLOT_W = 1 + TRIBICA_TAG_W;
  localparam int unsigned SEED_W = 32;
  localparam int unsigned KEY_W = 32;
  localparam int unsigned MAX_LEVELS = 8;

  function automatic int unsigned tribica_levels(input int unsigned addr_w);
    return (addr_w - 3) / TRIBICA_LEVEL_BITS;
  endfunction

  function automatic int unsigned tribica_low_bits(input int unsigned addr_w);
    return addr_w - TRIBICA_LEVEL_BITS * tribica_levels(addr_w);
  endfunction

  // Bin index width at one level, which is the level memory address width
  // less the node bits already resolved
  function automatic int unsigned tribica_bin_w(input int unsigned addr_w,
                                                input int unsigned level);
    return addr_w + 1 - TRIBICA_LEVEL_BITS * level;
  endfunction

  // Keyed level hash. Three add-shift rounds, so each round fits one
  // pipeline stage at the target clock; the bins are the top bits.
  function automatic logic [31:0] tribica_hash(input logic [KEY_W-1:0] key,
                                               input logic [SEED_W-1:0] seed);
    logic [31:0] x;
    x = key ^ seed;
    x = x + (x << 10);
    x = x ^ (x >> 6);
    x = x + (x << 3);
    x = x ^ (x >> 11);
    x = x + (x << 15);
    x = x ^ (x >> 13);
    return x;
  endfunction

  // Rules
  localparam int unsigned PORT_GROUPS = 16;
  localparam int unsigned PORT_GROUP_W = $clog2(PORT_GROUPS);
  localparam int unsigned PORT_RANGES = 32;
  localparam int unsigned PRIORITY_W = 8;
  localparam int unsigned STAT_GROUPS = 32;
  localparam int unsigned STAT_GROUP_W = $clog2(STAT_GROUPS);
  localparam int unsigned RECORD_EVENTS = 16;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_EVENTS + 1);
  localparam int unsigned EVENT_COUNT_W = 20;
  localparam int unsigned IMAGE_GEN_W = 16;
  localparam int unsigned EPOCHS = 2;

  typedef enum logic [1:0] {
    ACTION_PASS = 2'd0,
    ACTION_ALERT = 2'd1,
    ACTION_DROP = 2'd2,
    ACTION_DROP_FLOW = 2'd3
  } action_e;

  // Protocol mask bits of a rule
  localparam int unsigned PROTO_TCP_BIT = 0;
  localparam int unsigned PROTO_UDP_BIT = 1;

  typedef struct packed {
    logic [STAT_GROUP_W-1:0] stat_group;
    action_e action;
    logic [PRIORITY_W-1:0] prio;
    logic [PORT_GROUPS-1:0] port_groups;
    logic [1:0] protocols;
    logic [PKT_LEN_W-1:0] end_max;
    logic [PKT_LEN_W-1:0] end_min;
  } rule_t;

  localparam int unsigned RULE_W = $bits(rule_t);

  // One signature output: the signature and its rule
  typedef struct packed {
    rule_t rule;
    logic [SIG_ID_W-1:0] sig;
    logic valid;
  } sig_out_t;

  // Table items, as stored in item memory and in the image (fields from
  // bit 0 up are listed last)
  typedef struct packed {
    logic [STATE_W-1:0] state;
    logic start;
    logic [31:0] key;
  } chunk_item_t;

  typedef struct packed {
    sig_out_t out;
    logic [23:0] key;
  } short_item_t;

  typedef struct packed {sig_out_t out;} short1_item_t;

  typedef struct packed {
    logic [RANGE_COUNT_W-1:0] range_count;
    logic [RANGE_ADDR_W-1:0] range_base;
    logic [STATE_W-1:0] two_state;
    logic two_valid;
    logic [PAIR_KEY_W-1:0] key;
  } pair_item_t;

  typedef struct packed {
    logic [STATE_W-1:0] target;
    logic [STATE_W-1:0] hi;
    logic [STATE_W-1:0] lo;
  } range_t;

  typedef struct packed {
    logic [STATE_W-1:0] child;
    logic [31:0] chunk;
    logic valid;
  } continuation_t;

  typedef struct packed {
    logic [STATE_LIST_COUNT_W-1:0] list_count;
    logic [STATE_LIST_ADDR_W-1:0] list_base;
    logic [STATE_W-1:0] key;
  } output_item_t;

  typedef struct packed {
    logic [SUFFIX_LIST_COUNT_W-1:0] list_count;
    logic [SUFFIX_LIST_ADDR_W-1:0] list_base;
    logic [SUFFIX_KEY_W-1:0] key;
  } suffix_item_t;

  typedef struct packed {
    rule_t rule;
    logic [SIG_ID_W-1:0] sig;
  } list_entry_t;

  typedef struct packed {
    logic [PORT_GROUP_W-1:0] group;
    logic [15:0] hi;
    logic [15:0] lo;
    logic valid;
  } port_range_t;

  // Packet identity: head cell and its allocation generation
  typedef struct packed {
    logic [PKT_GEN_W-1:0] gen;
    logic [CELL_W-1:0] head;
  } pkt_id_t;

  // Places in a slice's job queue, each one a credit of the dispatcher. A
  // job with a carry read returns its credit about nine cycles after the
  // credit was spent, and the dispatcher issues one job every two cycles, so
  // five places keep a slice at that rate and the sixth covers a pop that
  // waits a cycle for the cell walk.
  localparam int unsigned JOB_QUEUE_DEPTH = 6;

  // Job places the dispatcher keeps per slice. A slice holds up to 46 jobs
  // (six in its job queue, eight descriptors and 32 packets from scan start
  // to verdict), so the places never hold a slice back. A power of two,
  // because the place ring's pointers wrap by overflow.
  localparam int unsigned SLICE_JOBS = 64;
  localparam int unsigned JOB_INDEX_W = $clog2(SLICE_JOBS);

  // Dispatcher job place, sent with the job and returned with its carry
  // write and acknowledge
  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [JOB_INDEX_W-1:0] index;
  } job_tag_t;

  typedef enum logic [3:0] {
    CLASS_TCP = 4'd0,
    CLASS_UDP = 4'd1,
    CLASS_NOT_IP = 4'd2,
    CLASS_NOT_L4 = 4'd3,
    CLASS_FRAGMENT = 4'd4,
    CLASS_TRUNCATED = 4'd5,
    CLASS_BAD_LENGTH = 4'd6,
    CLASS_TOO_DEEP = 4'd7,
    CLASS_MAC_ERROR = 4'd8
  } pkt_class_e;

  localparam int unsigned CLASSES = 9;

  typedef struct packed {
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [7:0] protocol;
    logic ipv6;
  } five_tuple_t;

  // Parser to dispatcher, issued after the last beat
  typedef struct packed {
    pkt_id_t id;
    logic [PORT_W-1:0] port;
    pkt_class_e pkt_class;
    five_tuple_t tuple;
    logic [PKT_LEN_W-1:0] pkt_len;
    logic [PKT_LEN_W-1:0] payload_offset;
    logic [PKT_LEN_W-1:0] payload_len;
    logic [31:0] tcp_seq;
    logic [7:0] tcp_flags;
    logic [63:0] timestamp;
  } pkt_desc_t;

  // Cross-packet scan context of one flow. A lane at the root has
  // state_valid clear, because every 18-bit value is a chain state.
  typedef struct packed {
    logic [CHUNK_ADDR_W-1:0] last_chunk;
    logic last_chunk_valid;
    logic [STATE_W-1:0] state;
    logic state_valid;
  } lane_carry_t;

  typedef struct packed {
    logic [IMAGE_GEN_W-1:0] image_gen;
    logic [31:0] next_seq;
    lane_carry_t [LANES-1:0] lanes;
    logic [CARRY_COUNT_W-1:0] byte_count;
    logic [CARRY_BYTES*8-1:0] bytes;
    logic valid;
  } carry_t;

  // Dispatcher to engine slice
  typedef struct packed {
    pkt_id_t id;
    job_tag_t tag;
    logic [PKT_LEN_W-1:0] payload_offset;
    logic [PKT_LEN_W-1:0] payload_len;
    logic [1:0] protocols;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [31:0] tcp_seq;
    logic carry_out_en;
    logic continue_flow;
    carry_t carry_in;
  } scan_job_t;

  typedef struct packed {
    logic [SIG_ID_W-1:0]  sig;
    logic [PKT_LEN_W-1:0] end_offset;
  } event_t;

  typedef struct packed {
    event_t evt;
    rule_t  rule;
    logic   valid;
  } lane_event_t;

  // Engine slice verdict, a fixed number of cycles after the scan ends
  typedef struct packed {
    pkt_id_t id;
    action_e action;
    logic matched;
    logic [PRIORITY_W-1:0] prio;
    logic [SIG_ID_W-1:0] deciding_sig;
    logic [STAT_GROUP_W-1:0] stat_group;
    logic [EVENT_COUNT_W-1:0] occurrences;
    logic [EVENT_COUNT_W-1:0] qualifying;
    logic [RECORD_COUNT_W-1:0] recorded;
    event_t [RECORD_EVENTS-1:0] events;
    logic carry_mismatch;
    logic epoch;
    logic [IMAGE_GEN_W-1:0] image_gen;
  } verdict_t;

  // Table image words broadcast by the table manager into the idle epoch.
  // Sections of a hashed detector: levels 0 to U-1, then TABLE_SECTION_LOW
  // and TABLE_SECTION_ITEMS. Every other table has only TABLE_SECTION_ITEMS.
  // Words of a section arrive in order, one item a word.
  localparam int unsigned TABLE_WORD_W = 128;
  localparam int unsigned TABLE_WORD_ADDR_W = 20;
  localparam logic [7:0] TABLE_FORMAT_VERSION = 8'd2;

  typedef enum logic [3:0] {
    TABLE_CHUNK = 4'd0,
    TABLE_SHORT2 = 4'd1,
    TABLE_SHORT3 = 4'd2,
    TABLE_PAIR = 4'd3,
    TABLE_SUFFIX1 = 4'd4,
    TABLE_SUFFIX2 = 4'd5,
    TABLE_SUFFIX3 = 4'd6,
    TABLE_OUTPUT = 4'd7,
    TABLE_SHORT1 = 4'd8,
    TABLE_CONTINUATION = 4'd9,
    TABLE_RANGE = 4'd10,
    TABLE_STATE_LIST = 4'd11,
    TABLE_SUFFIX1_LIST = 4'd12,
    TABLE_SUFFIX2_LIST = 4'd13,
    TABLE_SUFFIX3_LIST = 4'd14
  } table_id_e;

  localparam int unsigned HASHED_DETECTORS = 8;
  localparam logic [3:0] TABLE_SECTION_LOW = 4'd14;
  localparam logic [3:0] TABLE_SECTION_ITEMS = 4'd15;

  typedef struct packed {
    logic [TABLE_WORD_W-1:0] data;
    logic [TABLE_WORD_ADDR_W-1:0] word;
    logic [3:0] section;
    table_id_e table_id;
    logic epoch;
    logic valid;
  } table_write_t;

  // Engine to resolver to verdict unit, one cycle of four positions.
  // Event slots per lane in scan order: short 1, short 2, short 3, the
  // suffix 1, 2 and 3 lists, then the state list.
  localparam int unsigned EVENTS_PER_LANE = 3 + 3 * SUFFIX_LIST_MAX + STATE_LIST_MAX;
  localparam int unsigned EVENTS_PER_CYCLE = LANES * EVENTS_PER_LANE;

  typedef struct packed {
    pkt_id_t id;
    logic [1:0] protocols;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic epoch;
    logic [IMAGE_GEN_W-1:0] image_gen;
    logic carry_mismatch;
    logic [PKT_LEN_W-1:0] payload_len;
  } scan_packet_t;

  // Packet buffer read port of an engine: grant in the request cycle,
  // data BUFFER_READ_LATENCY cycles after the grant
  localparam int unsigned BUFFER_READ_LATENCY = 2;

  // Egress status in tuser
  typedef enum logic [1:0] {
    STATUS_SCANNED   = 2'd0,
    STATUS_ALERTED   = 2'd1,
    STATUS_UNSCANNED = 2'd2
  } egress_status_e;

  typedef struct packed {
    logic mac_error;
    logic [PORT_W-1:0] port;
  } ingress_user_t;

  typedef struct packed {
    egress_status_e status;
    logic [PORT_W-1:0] port;
  } egress_user_t;

  // Packet disposition from the dispatcher or a slice to release
  typedef enum logic [2:0] {
    DROP_NONE = 3'd0,
    DROP_VERDICT = 3'd1,
    DROP_CLASS = 3'd2,
    DROP_MAC_ERROR = 3'd3,
    DROP_OVERLOAD = 3'd4,
    DROP_FLOW_FLAG = 3'd5,
    DROP_NO_TABLE = 3'd6
  } drop_reason_e;

  typedef struct packed {
    pkt_id_t id;
    pkt_id_t pred;
    logic pred_valid;
    logic [PKT_LEN_W-1:0] pkt_len;
    logic [PORT_W-1:0] port;
  } release_link_t;

  // Policy that left a packet unscanned at arrival
  typedef enum logic [1:0] {
    CAUSE_NONE = 2'd0,
    CAUSE_OVERLOAD = 2'd1,
    CAUSE_NO_TABLE = 2'd2
  } unscanned_cause_e;

  typedef struct packed {
    pkt_id_t id;
    logic drop;
    drop_reason_e reason;
    egress_status_e status;
    action_e action;
    unscanned_cause_e cause;
  } release_verdict_t;

  // Flow tracker. The tiny size is a testbench build whose rows and stash
  // fill after a few hundred flows.
`ifdef MGD_FLOW_TINY
  localparam int unsigned FLOW_RECORD_W = 10;
  localparam int unsigned FLOW_ROW_W = 2;
  localparam int unsigned FLOW_SET_W = 6;
`elsif MGD_CFG_PNR
  localparam int unsigned FLOW_RECORD_W = 13;
  localparam int unsigned FLOW_ROW_W = 10;
  localparam int unsigned FLOW_SET_W = 8;
`else
  localparam int unsigned FLOW_RECORD_W = 20;
  localparam int unsigned FLOW_ROW_W = 17;
  localparam int unsigned FLOW_SET_W = 10;
`endif
  localparam int unsigned FLOW_RECORDS = 1 << FLOW_RECORD_W;
  localparam int unsigned FLOW_ROWS = 1 << FLOW_ROW_W;
  localparam int unsigned FLOW_ROW_ENTRIES = 8;
  localparam int unsigned FLOW_FINGERPRINT_W = 13;
  localparam int unsigned FLOW_STASH = 64;
  localparam int unsigned FLOW_SETS = 1 << FLOW_SET_W;
  localparam int unsigned FLOW_WAYS = 4;
  localparam int unsigned FLOW_MISSES = 32;
  localparam int unsigned FLOW_GEN_W = 8;
  localparam int unsigned FLOW_TAG_W = 8;
  localparam int unsigned FLOW_RECORD_BYTES = 64;

  typedef logic [FLOW_RECORD_W-1:0] flow_handle_t;

  typedef enum logic [2:0] {
    TCP_CASE_NONE = 3'd0,
    TCP_CASE_INIT = 3'd1,
    TCP_CASE_IN_ORDER = 3'd2,
    TCP_CASE_GAP = 3'd3,
    TCP_CASE_OVERLAP = 3'd4,
    TCP_CASE_RETRANSMIT = 3'd5
  } tcp_case_e;

  // Flow tracker to dispatcher, in descriptor order
  typedef struct packed {
    pkt_desc_t desc;
    logic scan;
    logic tracked;
    flow_handle_t flow;
    tcp_case_e tcp_case;
    logic carry_in_use;
    logic carry_out_en;
    pkt_id_t pred;
    logic pred_valid;
    // Missed the cache while the buffer was past its threshold: the policy
    // fate applies (scan is 0), a drop when overload_drop is set
    logic overload;
    logic overload_drop;
  } flow_desc_t;

  // Completion of one packet, and what the flow made of it
  typedef struct packed {
    pkt_id_t id;
    action_e action;
    logic dropped;
    logic [FLOW_TAG_W-1:0] tag;
  } flow_completion_t;

  typedef struct packed {
    pkt_id_t id;
    logic [FLOW_TAG_W-1:0] tag;
    logic drop_flow;
    logic drop_range;
  } flow_result_t;

  localparam int unsigned CNT_FLOW_LOOKUPS = 40;
  localparam int unsigned CNT_FLOW_HITS = 41;
  localparam int unsigned CNT_FLOW_MISSES = 42;
  localparam int unsigned CNT_FLOW_JOINS = 43;
  localparam int unsigned CNT_FLOW_FALSE_MATCHES = 44;
  localparam int unsigned CNT_FLOW_NEW = 45;
  localparam int unsigned CNT_FLOW_TIMEOUTS = 46;
  localparam int unsigned CNT_FLOW_STASHED = 47;
  localparam int unsigned CNT_FLOW_SET_FULL = 48;
  localparam int unsigned CNT_FLOW_WRITEBACKS = 49;
  localparam int unsigned CNT_FLOW_SWEEP_FREED = 50;
  localparam int unsigned CNT_FLOW_TCP_INIT = 51;
  localparam int unsigned CNT_FLOW_TCP_IN_ORDER = 52;
  localparam int unsigned CNT_FLOW_STALE_GEN = 53;
  localparam int unsigned CNT_FLOW_READ_ERRORS = 56;
  localparam int unsigned CNT_FLOW_WRITE_ERRORS = 57;
  localparam int unsigned CNT_FLOW_AGED = 58;
  localparam int unsigned CNT_FLOW_OVERLOAD_FORWARD = 59;
  localparam int unsigned CNT_FLOW_OVERLOAD_DROP = 60;
  localparam int unsigned CNT_FLOW_STALE_RESTART = 61;

  // Register map byte offsets
  localparam logic [CSR_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [CSR_ADDR_W-1:0] REG_CONFIG = 16'h0004;
  localparam logic [CSR_ADDR_W-1:0] REG_CONTROL = 16'h0008;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 16'h000C;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [CSR_ADDR_W-1:0] REG_CLASS_ACTION = 16'h0018;
  localparam logic [CSR_ADDR_W-1:0] REG_OVERLOAD_THRESHOLD = 16'h001C;
  localparam logic [CSR_ADDR_W-1:0] REG_FLOW_SEED0 = 16'h0020;
  localparam logic [CSR_ADDR_W-1:0] REG_FLOW_SEED1 = 16'h0024;
  localparam logic [CSR_ADDR_W-1:0] REG_FLOW_SEED2 = 16'h0028;
  localparam logic [CSR_ADDR_W-1:0] REG_FLOW_TIMEOUT = 16'h002C;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_ADDR_LO = 16'h0030;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_ADDR_HI = 16'h0034;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_LEN = 16'h0038;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_CTRL = 16'h003C;
  localparam logic [CSR_ADDR_W-1:0] REG_TABLE_STATUS = 16'h0040;
  localparam logic [CSR_ADDR_W-1:0] REG_RING_BASE_LO = 16'h0050;
  localparam logic [CSR_ADDR_W-1:0] REG_RING_BASE_HI = 16'h0054;
  localparam logic [CSR_ADDR_W-1:0] REG_RING_SIZE = 16'h0058;
  localparam logic [CSR_ADDR_W-1:0] REG_RING_PRODUCER = 16'h005C;
  localparam logic [CSR_ADDR_W-1:0] REG_RING_CONSUMER = 16'h0060;
  localparam logic [CSR_ADDR_W-1:0] REG_COALESCE_COUNT = 16'h0064;
  localparam logic [CSR_ADDR_W-1:0] REG_COALESCE_TIME = 16'h0068;
  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_CLEAR = 16'h0070;
  localparam logic [CSR_ADDR_W-1:0] REG_SCAN_PROFILE = 16'h0080;
  localparam logic [CSR_ADDR_W-1:0] REG_FLOW_TABLE_BASE_LO = 16'h0090;
  localparam logic [CSR_ADDR_W-1:0] REG_FLOW_TABLE_BASE_HI = 16'h0094;
  localparam logic [CSR_ADDR_W-1:0] REG_FLOW_SWEEP_INTERVAL = 16'h0098;
  localparam logic [CSR_ADDR_W-1:0] REG_COUNTER_BASE = 16'h1000;

  localparam logic [31:0] BLOCK_ID = 32'h4D47_4401;
  localparam logic [7:0] CLASS_ACTION_RESET = 8'hE0;
  localparam int unsigned OVERLOAD_THRESHOLD_RESET = 7168;
  localparam int unsigned FLOW_SWEEP_INTERVAL_RESET = 64;

  // Interrupt cause bits
  localparam int unsigned IRQ_LOAD_DONE = 0;
  localparam int unsigned IRQ_LOAD_ERROR = 1;
  localparam int unsigned IRQ_ALERT = 2;
  localparam int unsigned IRQ_ALERT_DROP = 3;
  localparam int unsigned IRQ_BITS = 4;

  // Counter indices
  localparam int unsigned COUNTERS = 96;
  localparam int unsigned COUNTER_W = $clog2(COUNTERS);
  localparam int unsigned CNT_RX_PORT = 0;
  localparam int unsigned CNT_TX_PORT = 4;
  localparam int unsigned CNT_MAC_ERROR_PORT = 8;
  localparam int unsigned CNT_CLASS = 12;
  localparam int unsigned CNT_ACTION = 21;
  localparam int unsigned CNT_OVERLOAD_FORWARD = 25;
  localparam int unsigned CNT_OVERLOAD_DROP = 26;
  localparam int unsigned CNT_NO_TABLE_FORWARD = 27;
  localparam int unsigned CNT_NO_TABLE_DROP = 28;
  localparam int unsigned CNT_CLASS_DROP = 29;
  localparam int unsigned CNT_CARRY_MISMATCH = 30;
  localparam int unsigned CNT_ALERT_WRITTEN = 31;
  localparam int unsigned CNT_ALERT_DROPPED = 32;
  localparam int unsigned CNT_FLOW_COLLISION = 33;
  localparam int unsigned CNT_TCP_GAP = 34;
  localparam int unsigned CNT_TCP_RETRANSMIT = 35;
  localparam int unsigned CNT_TCP_OVERLAP = 36;
  localparam int unsigned CNT_TCP_DROPPED_RESEND = 37;
  localparam int unsigned CNT_DROP_FLOW = 38;
  localparam int unsigned CNT_UNRECORDED = 39;
  localparam int unsigned CNT_ALERT_QUEUE_DROP = 54;
  localparam int unsigned CNT_ALERT_WRITE_ERROR = 55;
  localparam int unsigned CNT_STAT_GROUP = 64;

  // Alert ring. Table loads read with ID 0 and alert records are written
  // with ID 1, one ID for every write, so write responses return in order.
  localparam logic [HOST_ID_W-1:0] HOST_ID_ALERT = HOST_ID_W'(1);
  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned RING_SIZE_W = RING_INDEX_W + 1;
  localparam int unsigned ALERT_ENTRY_BYTES = 64;
  localparam int unsigned ALERT_RECORD_BYTES = 2 * ALERT_ENTRY_BYTES;
  localparam int unsigned ALERT_QUEUE_DEPTH = 64;
  // Records in flight on the host master: one record every eight cycles
  // holds while write responses return within 320 cycles
  localparam int unsigned ALERT_INFLIGHT = 40;

  // Fields of a packet that an alert needs, kept from parse time
  typedef struct packed {
    five_tuple_t tuple;
    logic [PORT_W-1:0] port;
    logic [63:0] timestamp;
    logic [31:0] tcp_seq;
  } alert_desc_t;

  typedef struct packed {
    alert_desc_t desc;
    action_e action;
    logic [RECORD_COUNT_W-1:0] recorded;
    logic [EVENT_COUNT_W-1:0] occurrences;
    logic [EVENT_COUNT_W-1:0] qualifying;
    logic [SIG_ID_W-1:0] deciding_sig;
    logic [IMAGE_GEN_W-1:0] image_gen;
    event_t [RECORD_EVENTS-1:0] events;
  } alert_record_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
