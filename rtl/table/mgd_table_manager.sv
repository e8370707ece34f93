// Table manager: loads a table image from host memory into the idle epoch of
// every slice and makes it active after a good load. The image is read in
// INCR bursts and checked as it streams, the header and geometry before any
// table word is written and the CRC-32 at the trailer. Every word after the
// header goes out on the broadcast bus or into the seed and port-range
// registers of the idle epoch. A failed load can leave the idle epoch's tables
// partly overwritten, so that epoch's image-valid flag drops at the first word
// written and rises again only with a good load.
module mgd_table_manager
  import mgd_pkg::*;
  import mgd_table_image_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers
    /* verilator lint_off UNUSEDSIGNAL */  // images are 16-byte aligned
    input  logic [HOST_ADDR_W-1:0] table_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           31:0] table_len,
    input  logic                   table_start,
    output logic                   load_busy,
    output logic [            3:0] load_result,
    output logic                   load_done_pulse,
    output logic                   load_error_pulse,

    // Epochs
    output logic                   active_epoch,
    output logic                   image_valid,
    output logic [     EPOCHS-1:0] epoch_image_valid,
    output logic [IMAGE_GEN_W-1:0] image_gen,
    output logic [IMAGE_GEN_W-1:0] epoch_image_gen  [EPOCHS],
    input  logic [     EPOCHS-1:0] slice_epoch_busy [SLICES],

    // Epoch copies of each slice
    output logic                   slice_active_epoch   [SLICES],
    output logic [IMAGE_GEN_W-1:0] slice_epoch_image_gen[SLICES][EPOCHS],

    // Tables of the slices
    output table_write_t              table_write,
    output logic         [SEED_W-1:0] seeds      [EPOCHS][HASHED_DETECTORS][MAX_LEVELS],
    output port_range_t               port_ranges[EPOCHS][     PORT_RANGES],

    // Host AXI4 read channels
    output logic [  HOST_ID_W-1:0] host_arid,
    output logic [HOST_ADDR_W-1:0] host_araddr,
    output logic [            7:0] host_arlen,
    output logic [            2:0] host_arsize,
    output logic [            1:0] host_arburst,
    output logic                   host_arvalid,
    input  logic                   host_arready,
    /* verilator lint_off UNUSEDSIGNAL */  // one ID is used, so responses stay in order
    input  logic [  HOST_ID_W-1:0] host_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [HOST_DATA_W-1:0] host_rdata,
    input  logic [            1:0] host_rresp,
    /* verilator lint_off UNUSEDSIGNAL */  // beats are counted against the requests
    input  logic                   host_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   host_rvalid,
    output logic                   host_rready
);

  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned PAGE_BEATS = 4096 / WORD_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS + 1);
  localparam int unsigned PENDING_BEATS = 8 * BURST_BEATS;
  localparam int unsigned PENDING_W = $clog2(PENDING_BEATS + 1);
  localparam int unsigned WORD_COUNT_W = $clog2(IMAGE_WORDS + 1);
  localparam int unsigned SETTLE_CYCLES = 4;
  // Header words that decide a load, all that is read when the length is off
  localparam int unsigned CHECKED_WORDS = 2;
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [1:0] AXI_RESP_OKAY = 2'd0;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_WAIT_EPOCH,
    LOAD_STREAM,
    LOAD_SETTLE
  } load_state_e;

  load_state_e load_state;
  logic target_epoch;
  logic [HOST_ADDR_W-1:0] load_len_q;
  logic stream_fault_q;
  load_result_e stream_result_q;
  logic [$clog2(SETTLE_CYCLES+1)-1:0] settle_count_q;
  logic stream_start;
  logic stream_end;
  logic stream_good;
  logic [HOST_ADDR_W-1:4] table_addr_q;
  logic beat_valid_s1;
  logic beat_error_s1;
  logic [HOST_DATA_W-1:0] beat_data_s1;
  logic trailer_pending_q;

  // Segment table of the image
  segment_t segment_rom[SEGMENTS];

  for (genvar s = 0; s < SEGMENTS; s++) begin : g_segment_rom
    assign segment_rom[s] = image_segment(s);
  end

  // Epochs in use by some slice
  logic [EPOCHS-1:0] epoch_busy;
  logic [EPOCHS-1:0] epoch_busy_q;
  logic target_busy;

  always_comb begin
    epoch_busy = '0;
    for (int s = 0; s < SLICES; s++) begin
      epoch_busy = epoch_busy | slice_epoch_busy[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_busy_q <= '1;
    end else begin
      epoch_busy_q <= epoch_busy;
    end
  end

  // Both flags are registered and the target's is picked after the flop,
  // because the target flips in the cycle that takes the start. A stale clear
  // flag is safe, since an epoch that is not active takes no new packets.
  // The slices see a switch a cycle late and can still take a packet into
  // the old epoch then, so the idle epoch counts as busy until that packet
  // shows in epoch_busy_q.
  logic [1:0] switch_recent_q;

  assign target_busy = epoch_busy_q[target_epoch] || (switch_recent_q != '0);

  // Read requests
  localparam int unsigned PAGE_LOW = $clog2(PAGE_BEATS * WORD_BYTES);

  logic [HOST_ADDR_W-1:PAGE_LOW] read_page_q;
  logic [PAGE_W-2:0] read_beat_q;
  logic page_carry_q;
  logic [WORD_COUNT_W-1:0] words_left_q;
  logic [PENDING_W-1:0] beats_pending_q;
  logic [BURST_W-1:0] burst_beats;
  logic [BURST_W-1:0] burst_beats_q;
  logic burst_fresh_q;
  logic [PAGE_W-1:0] page_beats;
  logic request_issue;
  logic request_accept;
  logic beat_accept;

  assign page_beats = PAGE_W'(PAGE_BEATS) - PAGE_W'(read_beat_q);

  always_comb begin
    burst_beats = BURST_W'(BURST_BEATS);
    if (32'(words_left_q) < BURST_BEATS) begin
      burst_beats = BURST_W'(words_left_q);
    end
    if (32'(page_beats) < 32'(burst_beats)) begin
      burst_beats = BURST_W'(page_beats);
    end
  end

  // The burst length is registered to keep it off the address adder, so a
  // request waits one cycle after the address or the word count moved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_fresh_q <= 1'b0;
    end else begin
      burst_fresh_q <= !(stream_start || request_issue);
    end
  end

  always_ff @(posedge clk) begin
    burst_beats_q <= burst_beats;
  end

  assign request_issue = (load_state == LOAD_STREAM) && burst_fresh_q && !stream_fault_q &&
      !host_arvalid && (words_left_q != '0) &&
      (32'(beats_pending_q) + BURST_BEATS <= PENDING_BEATS);
  assign request_accept = host_arvalid && host_arready;
  assign beat_accept = host_rvalid && host_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_arvalid    <= 1'b0;
      beats_pending_q <= '0;
      words_left_q    <= '0;
      read_page_q     <= '0;
      read_beat_q     <= '0;
      page_carry_q    <= 1'b0;
    end else begin
      if (request_issue) begin
        host_arvalid <= 1'b1;
      end else if (request_accept) begin
        host_arvalid <= 1'b0;
      end

      beats_pending_q <= beats_pending_q + (request_issue ? PENDING_W'(burst_beats_q) : '0) -
          (beat_accept ? PENDING_W'(1) : '0);

      // A burst ends at most at the page end, and the page number moves on
      // a cycle later, off the burst adder
      if (stream_start) begin
        words_left_q <= (load_len_q == HOST_ADDR_W'(IMAGE_BYTES)) ?
            WORD_COUNT_W'(IMAGE_WORDS) : WORD_COUNT_W'(CHECKED_WORDS);
        read_page_q <= table_addr_q[HOST_ADDR_W-1:PAGE_LOW];
        read_beat_q <= table_addr_q[PAGE_LOW-1:4];
        page_carry_q <= 1'b0;
      end else if (request_issue) begin
        words_left_q <= words_left_q - WORD_COUNT_W'(burst_beats_q);
        {page_carry_q, read_beat_q} <= PAGE_W'(read_beat_q) + PAGE_W'(burst_beats_q);
      end else if (page_carry_q) begin
        read_page_q  <= read_page_q + 1'b1;
        page_carry_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_issue) begin
      host_araddr <= {read_page_q, read_beat_q, 4'd0};
      host_arlen  <= 8'(burst_beats_q - 1'b1);
    end
  end

  assign host_arid = '0;
  assign host_arsize = AXI_SIZE_16;
  assign host_arburst = AXI_BURST_INCR;

  // Read data is always taken, but not while in reset
  logic read_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_enable_q <= 1'b0;
    end else begin
      read_enable_q <= 1'b1;
    end
  end

  assign host_rready = read_enable_q;

  // Load control

  assign stream_start = (load_state == LOAD_WAIT_EPOCH) && !target_busy;
  assign stream_end = (load_state == LOAD_STREAM) && !host_arvalid && (beats_pending_q == '0) &&
      (stream_fault_q || words_left_q == '0) && !beat_valid_s1 && !trailer_pending_q;
  assign stream_good = stream_end && !stream_fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state       <= LOAD_IDLE;
      target_epoch     <= 1'b1;
      table_addr_q     <= '0;
      load_len_q       <= '0;
      settle_count_q   <= '0;
      load_result      <= RESULT_NONE;
      load_done_pulse  <= 1'b0;
      load_error_pulse <= 1'b0;
    end else begin
      load_done_pulse  <= 1'b0;
      load_error_pulse <= 1'b0;
      case (load_state)
        LOAD_IDLE: begin
          if (table_start) begin
            target_epoch <= !active_epoch;
            table_addr_q <= table_addr[HOST_ADDR_W-1:4];
            load_len_q   <= HOST_ADDR_W'(table_len);
            if (table_len < 32'(CHECKED_WORDS * WORD_BYTES) || table_len[3:0] != 4'd0) begin
              load_result      <= RESULT_LENGTH;
              load_error_pulse <= 1'b1;
            end else begin
              load_state <= LOAD_WAIT_EPOCH;
            end
          end
        end
        LOAD_WAIT_EPOCH: begin
          if (stream_start) begin
            load_state <= LOAD_STREAM;
          end
        end
        LOAD_STREAM: begin
          if (stream_good) begin
            load_state     <= LOAD_SETTLE;
            settle_count_q <= '0;
          end else if (stream_end) begin
            load_state       <= LOAD_IDLE;
            load_result      <= stream_result_q;
            load_error_pulse <= 1'b1;
          end
        end
        LOAD_SETTLE: begin
          settle_count_q <= settle_count_q + 1'b1;
          if (32'(settle_count_q) == SETTLE_CYCLES - 1) begin
            load_state      <= LOAD_IDLE;
            load_result     <= RESULT_GOOD;
            load_done_pulse <= 1'b1;
          end
        end
        default: load_state <= LOAD_IDLE;
      endcase
    end
  end

  assign load_busy = (load_state != LOAD_IDLE);

  // Epoch switch
  logic switch_epoch;

  assign switch_epoch = (load_state == LOAD_SETTLE) && (32'(settle_count_q) == SETTLE_CYCLES - 1);

  // Response beats

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_accept && (load_state == LOAD_STREAM);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_error_s1 <= 1'b0;
    end else if (beat_accept) begin
      beat_error_s1 <= (host_rresp != AXI_RESP_OKAY);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      beat_data_s1 <= host_rdata;
    end
  end

  // Position in the image
  logic [SEGMENT_W-1:0] segment_q;
  segment_t segment_info_q;
  segment_t segment_next_q;
  logic [TABLE_WORD_ADDR_W-1:0] section_word_q;
  logic segment_done;
  logic [SEGMENT_W:0] segment_fetch;

  assign segment_done = beat_valid_s1 && (section_word_q == segment_info_q.words - 1'b1);
  assign segment_fetch = (SEGMENT_W + 1)'(segment_q) + (segment_done ? (SEGMENT_W + 1)'(2) :
      (SEGMENT_W + 1)'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_q      <= '0;
      segment_info_q <= '0;
      segment_next_q <= '0;
      section_word_q <= '0;
    end else if (stream_start) begin
      segment_q      <= '0;
      segment_info_q <= segment_rom[0];
      segment_next_q <= segment_rom[1];
      section_word_q <= '0;
    end else begin
      if (segment_done) begin
        segment_q      <= segment_q + 1'b1;
        segment_info_q <= segment_next_q;
        section_word_q <= '0;
      end else if (beat_valid_s1) begin
        section_word_q <= section_word_q + 1'b1;
      end
      segment_next_q <= (32'(segment_fetch) < SEGMENTS) ?
          segment_rom[segment_fetch[SEGMENT_W-1:0]] : '0;
    end
  end

  // Header and CRC checks
  logic [31:0] crc_q;
  logic [31:0] crc_data_q;
  logic crc_data_valid_q;
  logic [31:0] crc_current;
  logic header_magic_bad_q;
  logic header_config_bad_q;
  logic header_length_bad_q;
  logic header_word0;
  logic header_word1;
  logic trailer_word;
  logic beat_fault;
  load_result_e beat_result;

  assign header_word0 = beat_valid_s1 && (segment_info_q.kind == SEGMENT_HEADER) &&
      (section_word_q == TABLE_WORD_ADDR_W'(0));
  assign header_word1 = beat_valid_s1 && (segment_info_q.kind == SEGMENT_HEADER) &&
      (section_word_q == TABLE_WORD_ADDR_W'(1));
  assign trailer_word = beat_valid_s1 && (segment_info_q.kind == SEGMENT_TRAILER);

  always_comb begin
    beat_fault  = 1'b0;
    beat_result = RESULT_READ_ERROR;
    if (beat_valid_s1 && beat_error_s1) begin
      beat_fault = 1'b1;
    end else if (header_word1) begin
      if (header_magic_bad_q) begin
        beat_fault  = 1'b1;
        beat_result = RESULT_MAGIC;
      end else if (header_config_bad_q || beat_data_s1 != IMAGE_GEOMETRY) begin
        beat_fault  = 1'b1;
        beat_result = RESULT_GEOMETRY;
      end else if (header_length_bad_q) begin
        beat_fault  = 1'b1;
        beat_result = RESULT_LENGTH;
      end
    end
  end

  // Trailer compare a cycle late, once the last body word is in the CRC
  logic [31:0] trailer_crc_q;
  logic crc_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trailer_pending_q <= 1'b0;
    end else begin
      trailer_pending_q <= trailer_word && !beat_error_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (trailer_word) begin
      trailer_crc_q <= beat_data_s1[31:0];
    end
  end

  assign crc_fault = trailer_pending_q && (trailer_crc_q != ~crc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_fault_q  <= 1'b0;
      stream_result_q <= RESULT_NONE;
    end else if (stream_start) begin
      stream_fault_q  <= 1'b0;
      stream_result_q <= RESULT_NONE;
    end else if ((beat_fault || crc_fault) && !stream_fault_q) begin
      stream_fault_q  <= 1'b1;
      stream_result_q <= beat_fault ? beat_result : RESULT_CRC;
    end
  end

  // The CRC is linear, so a word's own term is computed a cycle ahead and
  // only the 32-bit state step stays in the loop, to keep it short
  assign crc_current = crc32_state_step(crc_q) ^ crc_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_data_valid_q <= 1'b0;
    end else begin
      crc_data_valid_q <= beat_valid_s1 && !trailer_word && !stream_start;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_start) begin
      crc_q <= '1;
    end else if (crc_data_valid_q) begin
      crc_q <= crc_current;
    end
    if (beat_valid_s1 && !trailer_word) begin
      crc_data_q <= crc32_data_step(beat_data_s1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_magic_bad_q  <= 1'b0;
      header_config_bad_q <= 1'b0;
      header_length_bad_q <= 1'b0;
    end else if (header_word0) begin
      header_magic_bad_q <= (beat_data_s1[31:0] != IMAGE_MAGIC) ||
          (beat_data_s1[39:32] != IMAGE_VERSION);
      header_config_bad_q <= (beat_data_s1[47:40] != CONFIG_ID);
      header_length_bad_q <= (beat_data_s1[95:64] != 32'(IMAGE_BYTES)) ||
          (load_len_q != HOST_ADDR_W'(IMAGE_BYTES));
    end
  end

  // Word routing, never after a fault
  logic route_word;
  logic route_seeds;
  logic route_ranges;
  logic route_table;

  assign route_word   = beat_valid_s1 && !beat_error_s1 && !stream_fault_q;
  assign route_seeds  = route_word && (segment_info_q.kind == SEGMENT_SEEDS);
  assign route_ranges = route_word && (segment_info_q.kind == SEGMENT_RANGES);
  assign route_table  = route_word && (segment_info_q.kind == SEGMENT_TABLE);

  logic write_valid_q;
  table_write_t write_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= route_table;
    end
  end

  always_ff @(posedge clk) begin
    if (route_table) begin
      write_word_q.valid    <= 1'b1;
      write_word_q.epoch    <= target_epoch;
      write_word_q.table_id <= segment_info_q.table_id;
      write_word_q.section  <= segment_info_q.section;
      write_word_q.word     <= section_word_q;
      write_word_q.data     <= beat_data_s1;
    end
  end

  always_comb begin
    table_write = write_word_q;
    table_write.valid = write_valid_q;
  end

  // Seeds, four slots a word, two words a detector
  localparam int unsigned SEEDS_PER_WORD = TABLE_WORD_W / SEED_W;

  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch_seeds
    for (genvar d = 0; d < HASHED_DETECTORS; d++) begin : g_detector
      for (genvar s = 0; s < MAX_LEVELS; s++) begin : g_slot
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            seeds[e][d][s] <= '0;
          end else if (route_seeds && (target_epoch == 1'(e)) &&
                       (section_word_q == TABLE_WORD_ADDR_W'(2 * d + s / SEEDS_PER_WORD))) begin
            seeds[e][d][s] <= beat_data_s1[SEED_W*(s%SEEDS_PER_WORD)+:SEED_W];
          end
        end
      end
    end

    for (genvar r = 0; r < PORT_RANGES; r++) begin : g_range
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_ranges[e][r] <= '0;
        end else if (route_ranges && (target_epoch == 1'(e)) &&
                     (section_word_q == TABLE_WORD_ADDR_W'(r))) begin
          port_ranges[e][r] <= beat_data_s1[$bits(port_range_t)-1:0];
        end
      end
    end
  end

  // Epoch state
  logic first_write;

  assign first_write = route_seeds && (section_word_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_epoch      <= 1'b0;
      image_gen         <= '0;
      epoch_image_valid <= '0;
      for (int e = 0; e < EPOCHS; e++) begin
        epoch_image_gen[e] <= '0;
      end
    end else if (switch_epoch) begin
      active_epoch                    <= target_epoch;
      image_gen                       <= image_gen + 1'b1;
      epoch_image_gen[target_epoch]   <= image_gen + 1'b1;
      epoch_image_valid[target_epoch] <= 1'b1;
    end else if (first_write) begin
      epoch_image_valid[target_epoch] <= 1'b0;
    end
  end

  assign image_valid = epoch_image_valid[active_epoch];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_recent_q <= '0;
    end else begin
      switch_recent_q <= {switch_recent_q[0], switch_epoch};
    end
  end

  // One copy of the epoch state for each slice, a cycle behind, so that no
  // register drives all ten slices
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice_epoch
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_active_epoch[slice] <= 1'b0;
        for (int e = 0; e < EPOCHS; e++) begin
          slice_epoch_image_gen[slice][e] <= '0;
        end
      end else begin
        slice_active_epoch[slice] <= active_epoch;
        for (int e = 0; e < EPOCHS; e++) begin
          slice_epoch_image_gen[slice][e] <= epoch_image_gen[e];
        end
      end
    end
  end

endmodule
