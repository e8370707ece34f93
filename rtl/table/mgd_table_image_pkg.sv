// Table image geometry of the build: the segments of an image in order
package mgd_table_image_pkg;

  import mgd_pkg::*;

  localparam logic [31:0] IMAGE_MAGIC = 32'h4D47_4449;
  localparam logic [7:0] IMAGE_VERSION = TABLE_FORMAT_VERSION;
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
      4: return SUFFIX1_ADDR_W;
      5: return SUFFIX2_ADDR_W;
      6: return SUFFIX3_ADDR_W;
      default: return OUTPUT_ADDR_W;
    endcase
  endfunction

  // Segments of one detector: its levels, the low section and the items
  function automatic int unsigned detector_segments(input int unsigned detector);
    return tribica_levels(detector_addr_w(detector)) + 2;
  endfunction

  function automatic int unsigned hashed_segments();
    int unsigned total = 0;
    for (int unsigned d = 0; d < HASHED_DETECTORS; d++) total += detector_segments(d);
    return total;
  endfunction

  // Tables after the hashed detectors, one item a word
  localparam int unsigned PLAIN_TABLES = 7;

  function automatic table_id_e plain_table_id(input int unsigned index);
    return table_id_e'(4'(int'(TABLE_SHORT1) + index));
  endfunction

  function automatic int unsigned plain_table_words(input int unsigned index);
    case (index)
      0: return SHORT1_WORDS;
      1: return STATES;
      2: return RANGES;
      3: return STATE_LIST_ENTRIES;
      4: return SUFFIX1_LIST_ENTRIES;
      5: return SUFFIX2_LIST_ENTRIES;
      default: return SUFFIX3_LIST_ENTRIES;
    endcase
  endfunction

  localparam int unsigned SEGMENTS = 3 + hashed_segments() + PLAIN_TABLES + 1;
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
          segment.words   = TABLE_WORD_ADDR_W'(1 << addr_w);
        end
        return segment;
      end
      base += levels + 2;
    end
    if (index < base + PLAIN_TABLES) begin
      segment.kind = SEGMENT_TABLE;
      segment.table_id = plain_table_id(index - base);
      segment.section = TABLE_SECTION_ITEMS;
      segment.words = TABLE_WORD_ADDR_W'(plain_table_words(index - base));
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

  // Geometry bytes of header word 1, byte 0 lowest
  localparam logic [127:0] IMAGE_GEOMETRY = {
    4'(STATE_LIST_MAX),
    4'(SUFFIX_LIST_MAX),
    8'(SUFFIX3_LIST_ADDR_W),
    8'(SUFFIX2_LIST_ADDR_W),
    8'(SUFFIX1_LIST_ADDR_W),
    8'(STATE_LIST_ADDR_W),
    8'(SUFFIX3_ADDR_W),
    8'(SUFFIX2_ADDR_W),
    8'(SUFFIX1_ADDR_W),
    8'(OUTPUT_ADDR_W),
    8'(RANGE_ADDR_W),
    8'(PAIR_ADDR_W),
    8'(SHORT3_ADDR_W),
    8'(SHORT2_ADDR_W),
    8'(CHUNK_ADDR_W),
    8'(STATE_W),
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
