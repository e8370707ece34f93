// Engine slice pipeline types and stage offsets
package mgd_engine_pkg;

  import mgd_pkg::*;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each module uses some

  // Detector latencies, lookup valid to result valid
  function automatic int unsigned tribica_latency(input int unsigned addr_w);
    return tribica_levels(addr_w) + 8;
  endfunction

  function automatic int unsigned max2(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  localparam int unsigned CHUNK_LATENCY = tribica_latency(CHUNK_ADDR_W);
  localparam int unsigned SHORT2_LATENCY = tribica_latency(SHORT2_ADDR_W);
  localparam int unsigned SHORT3_LATENCY = tribica_latency(SHORT3_ADDR_W);
  localparam int unsigned PAIR_LATENCY = tribica_latency(PAIR_ADDR_W);
  localparam int unsigned OUTPUT_LATENCY = tribica_latency(OUTPUT_ADDR_W);
  localparam int unsigned SUFFIX1_LATENCY = tribica_latency(SUFFIX1_ADDR_W);
  localparam int unsigned SUFFIX2_LATENCY = tribica_latency(SUFFIX2_ADDR_W);
  localparam int unsigned SUFFIX3_LATENCY = tribica_latency(SUFFIX3_ADDR_W);
  localparam int unsigned SHORT1_LATENCY = 1;
  localparam int unsigned LIST_LATENCY = 1;

  // Pipeline stages of a lane, counted from the window stage:
  //   detect  chunk, short 1, short 2 and short 3 results
  //   issue   pair entry and its ranges, into the chain step
  //   result  states before and after the step
  //   list    output and suffix entries, list memories read
  //   event   list entries and short outputs become events
  localparam int unsigned DETECT_STAGES = max2(
      max2(CHUNK_LATENCY, SHORT1_LATENCY), max2(SHORT2_LATENCY, SHORT3_LATENCY)
  );
  localparam int unsigned CHAIN_STAGES = PAIR_LATENCY + LIST_LATENCY;
  localparam int unsigned STEP_STAGES = 2;
  localparam int unsigned LOOKUP_STAGES = max2(
      max2(OUTPUT_LATENCY, SUFFIX1_LATENCY), max2(SUFFIX2_LATENCY, SUFFIX3_LATENCY)
  );

  // Stream window of four positions and three bytes of look-ahead
  localparam int unsigned WINDOW_BYTES = LANES + CARRY_BYTES;

  // Key and item widths
  localparam int unsigned SIG_OUT_W = $bits(sig_out_t);
  localparam int unsigned CHUNK_KEY_W = 32;
  localparam int unsigned SHORT_KEY_W = 24;
  localparam int unsigned CHUNK_ITEM_W = $bits(chunk_item_t);
  localparam int unsigned SHORT_ITEM_W = $bits(short_item_t);
  localparam int unsigned SHORT1_ITEM_W = $bits(short1_item_t);
  localparam int unsigned PAIR_ITEM_W = $bits(pair_item_t);
  localparam int unsigned OUTPUT_ITEM_W = $bits(output_item_t);
  localparam int unsigned SUFFIX_ITEM_W = $bits(suffix_item_t);
  localparam int unsigned RANGE_W = $bits(range_t);
  localparam int unsigned LIST_ENTRY_W = $bits(list_entry_t);
  localparam int unsigned CONTINUATION_W = $bits(continuation_t);

  // Event slots of one lane, in scan order
  localparam int unsigned SLOT_SHORT1 = 0;
  localparam int unsigned SLOT_SUFFIX = 3;
  localparam int unsigned SLOT_STATE = SLOT_SUFFIX + 3 * SUFFIX_LIST_MAX;

  // Packets held between scan start and verdict out. The fixed part of the
  // pipeline is about 55 cycles, and the shortest scan the dispatcher can
  // feed is one packet every two cycles, so 32 keep that rate.
  localparam int unsigned VERDICT_QUEUE_DEPTH = 32;
  localparam int unsigned INFLIGHT_W = $clog2(VERDICT_QUEUE_DEPTH + 1);

  // Descriptors fetched ahead of the scan, enough to cover a cell read of
  // every one-cycle packet in between
  localparam int unsigned DESC_QUEUE_DEPTH = 8;

  // Jobs from take to verdict out: the job queue (JOB_QUEUE_DEPTH, set with
  // the dispatcher's credits), the descriptors and the packets between scan
  // start and verdict
  localparam int unsigned SLICE_PACKETS = JOB_QUEUE_DEPTH + DESC_QUEUE_DEPTH + VERDICT_QUEUE_DEPTH;

  // One scan cycle of the window stage and every stage after it. The carry
  // of a packet with keep set replaces the slice's saved carry.
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic keep;
    logic epoch;
    logic [PKT_LEN_W-1:0] position;
    logic [1:0] carry_count;
    logic [3:0] remaining;
  } scan_meta_t;

  // Packet context, sent with the first window of a packet. A forwarded
  // packet takes its lanes from the slice's saved carry, lane a from the
  // saved lane a + rotate, in place of the lanes field.
  typedef struct packed {
    scan_packet_t packet;
    job_tag_t tag;
    lane_carry_t [LANES-1:0] lanes;
    logic forward;
    logic [1:0] rotate;
    logic [1:0] start_align;
    logic carry_out_en;
    logic [31:0] next_seq;
    logic [PKT_LEN_W-1:0] len_cycles;
  } scan_context_t;

  // Last stream bytes, sent with the last window of a packet
  typedef struct packed {
    logic [1:0] byte_count;
    logic [CARRY_BYTES*8-1:0] bytes;
  } scan_tail_t;

  // Detector results of one lane at the detect stage
  typedef struct packed {
    logic chunk_hit;
    logic chunk_start;
    logic [STATE_W-1:0] chunk_state;
    logic [CHUNK_ADDR_W-1:0] chunk_id;
    logic [31:0] chunk_bytes;
    logic short2_hit;
    logic [SHORT2_ADDR_W-1:0] short2_id;
    sig_out_t short2_out;
    logic short3_hit;
    logic [SHORT3_ADDR_W-1:0] short3_id;
    sig_out_t short3_out;
    sig_out_t short1_out;
    logic [7:0] first_byte;
  } lane_detect_t;

  // Whether a lane window of some bytes fits in the stream
  function automatic logic lane_fits(input logic valid, input logic [3:0] remaining,
                                     input int unsigned lane, input int unsigned bytes);
    return valid && (32'(remaining) >= lane + bytes);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
