// Table image geometry of the build: the segments of an image in order
package mgd_table_image_pkg;

  import mgd_pkg::*;

  localparam logic [31:0] IMAGE_MAGIC = 32'h4D47_4449;
  localparam logic [7:0] IMAGE_VERSION = 8'd1;
  localparam int unsigned HEADER_WORDS = 4;
  localparam int unsigned SEED_WORDS = 2 * HASHED_DETECTORS;
  localparam int unsigned RANGE_WORDS = PORT_RANGES;
  localparam int unsigned SHORT1_WORDS = 256;
  localparam int unsigned WORD_BYTES = TABLE_WORD_W / 8;

  // Segment kinds
  typedef enum logic [2:0] {
    SEGMENT_HEADER,
    SEGMENT_SEEDS,
    SEGMENT_RANGES,
    SEGMENT_TABLE,
    SEGMENT_TRAILER
  } segment_kind_e;

  typedef struct packed {
    segment_kind_e kind;
    table_id_e table_id;
    logic [3:0] section;
    logic [TABLE_WORD_ADDR_W-1:0] words;
  } segment_t;

  // Result codes of TABLE_STATUS.result
  typedef enum logic [3:0] {
    RESULT_NONE = 4'd0,
    RESULT_GOOD = 4'd1,
    RESULT_MAGIC = 4'd2,
    RESULT_GEOMETRY = 4'd3,
    RESULT_LENGTH = 4'd4,
    RESULT_CRC = 4'd5,
    RESULT_READ_ERROR = 4'd6
  } load_result_e;

  function automatic int unsigned detector_addr_w(input int unsigned detector);
    case (detector)
      0: return CHUNK_ADDR_W;
      1: return SHORT2_ADDR_W;
      2: return SHORT3_ADDR_W;
      3: return PAIR_ADDR_W;
      default: return SUFFIX_ADDR_W;
    endcase
  endfunction

  function automatic int unsigned detector_item_words(input int unsigned detector);
    int unsigned item_w;
    case (detector)
      0: item_w = $bits(chunk_item_t);
      1, 2: item_w = $bits(short_item_t);
      3: item_w = $bits(pair_item_t);
      default: item_w = $bits(suffix_item_t);
    endcase
    return (item_w + TABLE_WORD_W - 1) / TABLE_WORD_W;
  endfunction

  // Segments of one detector: its levels, the low section and the items
  function automatic int unsigned detector_segments(input int unsigned detector);
    return tribica_levels(detector_addr_w(detector)) + 2;
  endfunction

  localparam int unsigned SEGMENTS = 3 + detector_segments(
      0
  ) + detector_segments(
      1
  ) + detector_segments(
      2
  ) + detector_segments(
      3
  ) + detector_segments(
      4
  ) + detector_segments(
      5
  ) + detector_segments(
      6
  ) + 2;
  localparam int unsigned SEGMENT_W = $clog2(SEGMENTS);

  function automatic segment_t image_segment(input int unsigned index);
    segment_t segment;
    int unsigned base;
    segment = '{kind: SEGMENT_HEADER, table_id: TABLE_CHUNK, section: 4'd0, words: '0};
    if (index == 0) begin
      segment.words = TABLE_WORD_ADDR_W'(HEADER_WORDS);
      return segment;
    end
    if (index == 1) begin
      segment.kind  = SEGMENT_SEEDS;
      segment.words = TABLE_WORD_ADDR_W'(SEED_WORDS);
      return segment;
    end
    if (index == 2) begin
      segment.kind  = SEGMENT_RANGES;
      segment.words = TABLE_WORD_ADDR_W'(RANGE_WORDS);
      return segment;
    end
    base = 3;
    for (int unsigned d = 0; d < HASHED_DETECTORS; d++) begin
      int unsigned addr_w = detector_addr_w(d);
      int unsigned levels = tribica_levels(addr_w);
      if (index < base + levels + 2) begin
        segment.kind = SEGMENT_TABLE;
        segment.table_id = table_id_e'(d);
        if (index < base + levels) begin
          segment.section = 4'(index - base);
          segment.words   = TABLE_WORD_ADDR_W'(1 << (addr_w - 4));
        end else if (index == base + levels) begin
          segment.section = TABLE_SECTION_LOW;
          segment.words   = TABLE_WORD_ADDR_W'(1 << (addr_w - 2));
        end else begin
          segment.section = TABLE_SECTION_ITEMS;
          segment.words   = TABLE_WORD_ADDR_W'((1 << addr_w) * detector_item_words(d));
        end
        return segment;
      end
      base += levels + 2;
    end
    if (index == base) begin
      segment.kind = SEGMENT_TABLE;
      segment.table_id = TABLE_SHORT1;
      segment.section = TABLE_SECTION_ITEMS;
      segment.words = TABLE_WORD_ADDR_W'(SHORT1_WORDS);
      return segment;
    end
    segment.kind  = SEGMENT_TRAILER;
    segment.words = TABLE_WORD_ADDR_W'(1);
    return segment;
  endfunction

  function automatic int unsigned image_words();
    int unsigned total = 0;
    for (int unsigned s = 0; s < SEGMENTS; s++) begin
      total += 32'(image_segment(s).words);
    end
    return total;
  endfunction

  localparam int unsigned IMAGE_WORDS = image_words();
  localparam int unsigned IMAGE_BYTES = IMAGE_WORDS * WORD_BYTES;

  // Geometry bytes of header word 1
  localparam logic [63:0] IMAGE_GEOMETRY = {
    8'(SUFFIX_SLOTS),
    8'(PAIR_SLOTS),
    8'(SUFFIX_ADDR_W),
    8'(PAIR_ADDR_W),
    8'(SHORT3_ADDR_W),
    8'(SHORT2_ADDR_W),
    8'(CHUNK_ADDR_W),
    8'(SIG_ID_W)
  };

  // IEEE 802.3 CRC-32, reflected, one 128-bit word in stream byte order
  function automatic logic [31:0] crc32_word(input logic [31:0] crc,
                                             input logic [TABLE_WORD_W-1:0] data);
    logic [31:0] state = crc;
    for (int b = 0; b < TABLE_WORD_W; b++) begin
      state = (state[0] ^ data[b]) ? ((state >> 1) ^ 32'hEDB8_8320) : (state >> 1);
    end
    return state;
  endfunction

  // The word step is linear, so it is kept as two constant XOR matrices, one
  // row per output bit. Written as masked reductions, each bit becomes a
  // balanced XOR tree instead of the 128-step chain of the loop above.
  function automatic logic [31:0][31:0] crc32_state_rows();
    logic [31:0][31:0] rows;
    for (int j = 0; j < 32; j++) begin
      logic [31:0] column = crc32_word(32'(1) << j, '0);
      for (int i = 0; i < 32; i++) rows[i][j] = column[i];
    end
    return rows;
  endfunction

  function automatic logic [31:0][TABLE_WORD_W-1:0] crc32_data_rows();
    logic [31:0][TABLE_WORD_W-1:0] rows;
    for (int j = 0; j < TABLE_WORD_W; j++) begin
      logic [31:0] column = crc32_word('0, TABLE_WORD_W'(1) << j);
      for (int i = 0; i < 32; i++) rows[i][j] = column[i];
    end
    return rows;
  endfunction

  localparam logic [31:0][31:0] CRC32_STATE_ROWS = crc32_state_rows();
  localparam logic [31:0][TABLE_WORD_W-1:0] CRC32_DATA_ROWS = crc32_data_rows();

  function automatic logic [31:0] crc32_state_step(input logic [31:0] state);
    logic [31:0] next;
    for (int i = 0; i < 32; i++) next[i] = ^(state & CRC32_STATE_ROWS[i]);
    return next;
  endfunction

  function automatic logic [31:0] crc32_data_step(input logic [TABLE_WORD_W-1:0] data);
    logic [31:0] term;
    for (int i = 0; i < 32; i++) term[i] = ^(data & CRC32_DATA_ROWS[i]);
    return term;
  endfunction

endpackage
