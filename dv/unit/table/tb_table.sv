// Table manager test with a host-memory model: good and faulty images
module tb_table;

  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 12_000_000;
  localparam logic [31:0] MAGIC = 32'h4D47_4449;
  localparam longint IMAGE_BASE = 64'h0000_0012_3456_07A0;

  logic clk;
  logic rst_n;

  logic [HOST_ADDR_W-1:0] table_addr;
  logic [31:0] table_len;
  logic table_start;
  logic load_busy;
  logic [3:0] load_result;
  logic load_done_pulse;
  logic load_error_pulse;
  logic active_epoch;
  logic image_valid;
  logic [EPOCHS-1:0] epoch_image_valid;
  logic [IMAGE_GEN_W-1:0] image_gen;
  logic [IMAGE_GEN_W-1:0] epoch_image_gen[EPOCHS];
  logic [EPOCHS-1:0] slice_epoch_busy[SLICES];
  logic slice_active_epoch[SLICES];
  logic [IMAGE_GEN_W-1:0] slice_epoch_image_gen[SLICES][EPOCHS];
  table_write_t table_write;
  logic [SEED_W-1:0] seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
  port_range_t port_ranges[EPOCHS][PORT_RANGES];
  logic [HOST_ID_W-1:0] host_arid;
  logic [HOST_ADDR_W-1:0] host_araddr;
  logic [7:0] host_arlen;
  logic [2:0] host_arsize;
  logic [1:0] host_arburst;
  logic host_arvalid;
  logic host_arready;
  logic [HOST_ID_W-1:0] host_rid;
  logic [HOST_DATA_W-1:0] host_rdata;
  logic [1:0] host_rresp;
  logic host_rlast;
  logic host_rvalid;
  logic host_rready;

  mgd_table_manager u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_addr       (table_addr),
      .table_len        (table_len),
      .table_start      (table_start),
      .load_busy        (load_busy),
      .load_result      (load_result),
      .load_done_pulse  (load_done_pulse),
      .load_error_pulse (load_error_pulse),
      .active_epoch     (active_epoch),
      .image_valid      (image_valid),
      .epoch_image_valid(epoch_image_valid),
      .image_gen        (image_gen),
      .epoch_image_gen  (epoch_image_gen),
      .slice_epoch_busy (slice_epoch_busy),
      .slice_active_epoch(slice_active_epoch),
      .slice_epoch_image_gen(slice_epoch_image_gen),
      .table_write      (table_write),
      .seeds            (seeds),
      .port_ranges      (port_ranges),
      .host_arid        (host_arid),
      .host_araddr      (host_araddr),
      .host_arlen       (host_arlen),
      .host_arsize      (host_arsize),
      .host_arburst     (host_arburst),
      .host_arvalid     (host_arvalid),
      .host_arready     (host_arready),
      .host_rid         (host_rid),
      .host_rdata       (host_rdata),
      .host_rresp       (host_rresp),
      .host_rlast       (host_rlast),
      .host_rvalid      (host_rvalid),
      .host_rready      (host_rready)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors;

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // Image geometry from the interface specification
  function automatic int unsigned addr_w_of(int d);
    case (d)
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

  // Tables after the hashed detectors: short 1, continuation, ranges and lists
  function automatic int unsigned plain_words_of(int t);
    case (t)
      0: return 256;
      1: return 1 << STATE_W;
      2: return 1 << RANGE_ADDR_W;
      3: return 1 << STATE_LIST_ADDR_W;
      4: return 1 << SUFFIX1_LIST_ADDR_W;
      5: return 1 << SUFFIX2_LIST_ADDR_W;
      default: return 1 << SUFFIX3_LIST_ADDR_W;
    endcase
  endfunction

  // CRC-32 as zlib computes it, byte by byte
  function automatic logic [31:0] crc32_byte(logic [31:0] crc, logic [7:0] data);
    crc ^= 32'(data);
    for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    return crc;
  endfunction

  function automatic logic [31:0] crc32_words(logic [127:0] words[$], int unsigned count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int unsigned w = 0; w < count; w++) begin
      for (int b = 0; b < 16; b++) crc = crc32_byte(crc, words[w][8*b+:8]);
    end
    return ~crc;
  endfunction

  typedef struct {
    int unsigned image_word;
    table_id_e   table_id;
    logic [3:0]  section;
    int unsigned word;
  } route_t;

  logic [127:0] image[$];
  route_t routes[$];
  int unsigned seed_word;
  int unsigned range_word;
  int unsigned trailer_word;

  task automatic build_image();
    int unsigned w;
    image.delete();
    routes.delete();
    image.push_back('0);
    image.push_back({
                    8'h84,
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
                    });
    image.push_back(128'($urandom()));
    image.push_back('0);
    seed_word = image.size();
    for (int i = 0; i < 2 * HASHED_DETECTORS; i++) image.push_back({4{$urandom()}});
    range_word = image.size();
    for (int i = 0; i < PORT_RANGES; i++) image.push_back(128'({$urandom(), $urandom()}));
    for (int d = 0; d < HASHED_DETECTORS; d++) begin
      int unsigned a = addr_w_of(d);
      int unsigned levels = (a - 3) / 2;
      for (int l = 0; l < levels; l++) begin
        for (int i = 0; i < (1 << (a - 4)); i++) begin
          routes.push_back('{image.size(), table_id_e'(d), 4'(l), i});
          image.push_back({4{$urandom()}});
        end
      end
      for (int i = 0; i < (1 << (a - 2)); i++) begin
        routes.push_back('{image.size(), table_id_e'(d), TABLE_SECTION_LOW, i});
        image.push_back({4{$urandom()}});
      end
      for (int i = 0; i < (1 << a); i++) begin
        routes.push_back('{image.size(), table_id_e'(d), TABLE_SECTION_ITEMS, i});
        image.push_back({4{$urandom()}});
      end
    end
    for (int t = 0; t < 7; t++) begin
      for (int i = 0; i < plain_words_of(t); i++) begin
        routes.push_back('{image.size(), table_id_e'(int'(TABLE_SHORT1) + t), TABLE_SECTION_ITEMS, i
                         });
        image.push_back({4{$urandom()}});
      end
    end
    trailer_word = image.size();
    image.push_back('0);
    image[0] = {32'(SIGNATURES), 32'(16 * image.size()), 16'h0, CONFIG_ID, 8'd2, MAGIC};
    seal_image();
  endtask

  task automatic seal_image();
    image[trailer_word] = {96'h0, crc32_words(image, trailer_word)};
  endtask

  // Host memory model
  logic [127:0] memory[longint];
  bit error_word[longint];
  typedef struct {
    longint addr;
    int beats;
    longint ready_at;
  } burst_t;
  burst_t bursts[$];
  longint cycle;
  longint next_read_addr;
  int beats_read;
  int bursts_read;
  int beat_index;

  task automatic place_image(longint base);
    memory.delete();
    error_word.delete();
    foreach (image[i]) memory[(base>>4)+longint'(i)] = image[i];
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bursts.delete();
      host_arready <= 1'b0;
      host_rvalid  <= 1'b0;
      beat_index = 0;
    end else begin
      if (host_arvalid && host_arready) begin
        if (host_araddr != next_read_addr) begin
          fail($sformatf("read at %h, expected %h", host_araddr, next_read_addr));
        end
        next_read_addr = host_araddr + 16 * (longint'(host_arlen) + 1);
        bursts.push_back('{host_araddr, int'(host_arlen) + 1,
                         cycle + longint'($urandom_range(4, 40))});
        bursts_read++;
      end
      host_arready <= ($urandom_range(3) != 0);

      if (host_rvalid && host_rready) begin
        beat_index++;
        beats_read++;
        if (beat_index == bursts[0].beats) begin
          void'(bursts.pop_front());
          beat_index = 0;
        end
      end
      if (!host_rvalid || host_rready) begin
        host_rvalid <= 1'b0;
        if (bursts.size() != 0 && bursts[0].ready_at <= cycle && $urandom_range(4) != 0) begin
          longint word;
          word = (bursts[0].addr >> 4) + longint'(beat_index);
          host_rvalid <= 1'b1;
          host_rid <= '0;
          host_rdata <= memory.exists(word) ? memory[word] : {4{32'hDEAD_BEEF}};
          host_rresp <= error_word.exists(word) ? 2'b10 : 2'b00;
          host_rlast <= (beat_index == bursts[0].beats - 1);
        end
      end
    end
  end

  // Broadcast monitor
  int unsigned writes_seen;
  int unsigned route_index;
  logic expect_epoch;
  int unsigned route_limit;

  always @(posedge clk) begin
    if (rst_n && table_write.valid) begin
      writes_seen++;
      if (route_index >= route_limit) begin
        fail($sformatf("unexpected write %p", table_write));
      end else begin
        route_t r;
        r = routes[route_index];
        if (table_write.epoch !== expect_epoch || table_write.table_id !== r.table_id ||
            table_write.section !== r.section || 32'(table_write.word) !== r.word ||
            table_write.data !== image[r.image_word]) begin
          fail($sformatf(
               "write %0d: got %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
               route_index,
               table_write.epoch,
               table_write.table_id,
               table_write.section,
               table_write.word,
               expect_epoch,
               r.table_id,
               r.section,
               r.word
               ));
        end
        route_index++;
      end
    end
  end

  int done_pulses;
  int error_pulses;

  always @(posedge clk) begin
    if (rst_n && load_done_pulse) done_pulses++;
    if (rst_n && load_error_pulse) error_pulses++;
  end

  // One load and its expected outcome
  typedef struct {
    logic [SEED_W-1:0] seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
    port_range_t ranges[EPOCHS][PORT_RANGES];
  } epoch_tables_t;

  function automatic epoch_tables_t snapshot();
    epoch_tables_t t;
    foreach (seeds[e, d, s]) t.seeds[e][d][s] = seeds[e][d][s];
    foreach (port_ranges[e, r]) t.ranges[e][r] = port_ranges[e][r];
    return t;
  endfunction

  task automatic run_load(string name, int unsigned length, int expected_result,
                          int unsigned expected_writes, int expected_beats, bit touches_idle,
                          bit double_start);
    logic target;
    logic [IMAGE_GEN_W-1:0] gen_before;
    logic [EPOCHS-1:0] valid_before;
    epoch_tables_t tables_before;
    int waited;

    target = !active_epoch;
    gen_before = image_gen;
    valid_before = epoch_image_valid;
    tables_before = snapshot();
    expect_epoch = target;
    route_index = 0;
    route_limit = expected_writes;
    writes_seen = 0;
    beats_read = 0;
    bursts_read = 0;
    done_pulses = 0;
    error_pulses = 0;
    next_read_addr = IMAGE_BASE;

    @(posedge clk);
    table_addr  <= IMAGE_BASE;
    table_len   <= length;
    table_start <= 1'b1;
    @(posedge clk);
    table_start <= 1'b0;
    // a second start while busy is ignored
    if (double_start) begin
      repeat (3) @(posedge clk);
      table_start <= 1'b1;
      @(posedge clk);
      table_start <= 1'b0;
    end

    waited = 0;
    while (load_busy || done_pulses + error_pulses == 0) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES / 4) $fatal(1, "%s: load never finished", name);
    end
    repeat (2) @(posedge clk);

    if (32'(load_result) != expected_result) begin
      fail($sformatf("%s: result %0d, expected %0d", name, load_result, expected_result));
    end
    if (route_index != expected_writes || writes_seen != expected_writes) begin
      fail($sformatf("%s: %0d writes, expected %0d", name, writes_seen, expected_writes));
    end
    // A fault stops the reads early, otherwise every word is read once
    if (expected_beats >= 0 && beats_read != expected_beats) begin
      fail($sformatf("%s: %0d beats read, expected %0d", name, beats_read, expected_beats));
    end
    if (expected_beats < 0 && beats_read >= image.size()) begin
      fail($sformatf("%s: %0d beats read after a fault", name, beats_read));
    end
    if (bursts.size() != 0) fail($sformatf("%s: reads still outstanding", name));

    if (expected_result == 1) begin
      if (done_pulses != 1 || error_pulses != 0) fail($sformatf("%s: pulses", name));
      if (active_epoch !== target || image_gen !== gen_before + 1'b1 ||
          epoch_image_gen[target] !== gen_before + 1'b1 || !epoch_image_valid[target] ||
          !image_valid) begin
        fail($sformatf("%s: epoch state after a good load", name));
      end
      for (int d = 0; d < HASHED_DETECTORS; d++) begin
        for (int s = 0; s < MAX_LEVELS; s++) begin
          if (seeds[target][d][s] !== image[seed_word+2*d+s/4][32*(s%4)+:32]) begin
            fail($sformatf("%s: seed %0d/%0d", name, d, s));
          end
        end
      end
      for (int r = 0; r < PORT_RANGES; r++) begin
        if (port_ranges[target][r] !== image[range_word+r][36:0]) begin
          fail($sformatf("%s: port range %0d", name, r));
        end
      end
    end else begin
      if (done_pulses != 0 || error_pulses != 1) fail($sformatf("%s: pulses", name));
      if (active_epoch !== !target || image_gen !== gen_before) begin
        fail($sformatf("%s: epoch changed after a bad load", name));
      end
      // The idle epoch loses its image once its first word is written
      if (epoch_image_valid[target] !== (touches_idle ? 1'b0 : valid_before[target])) begin
        fail($sformatf("%s: image valid of the idle epoch", name));
      end
      if (epoch_image_valid[!target] !== valid_before[!target]) begin
        fail($sformatf("%s: image valid of the active epoch", name));
      end
    end

    // The active epoch's registers never change during a load
    foreach (seeds[e, d, s]) begin
      if (e != int'(target) && seeds[e][d][s] !== tables_before.seeds[e][d][s]) begin
        fail($sformatf("%s: seeds of the active epoch changed", name));
      end
    end
    foreach (port_ranges[e, r]) begin
      if (e != int'(target) && port_ranges[e][r] !== tables_before.ranges[e][r]) begin
        fail($sformatf("%s: port ranges of the active epoch changed", name));
      end
    end
    $display("%s: result %0d, %0d writes, %0d beats in %0d bursts", name, load_result, writes_seen,
             beats_read, bursts_read);
  endtask

  // Second load started in the idle cycle after a good load, while packets
  // stamped with the epoch just left are still in the slice
  localparam int unsigned HOLD_CYCLES = 300;
  localparam int unsigned RELEASE_CYCLES = 8;

  task automatic run_epoch_handover(int unsigned length, int unsigned table_words,
                                    int unsigned words);
    logic previous;
    logic loaded;
    epoch_tables_t tables_before;
    logic previous_valid;
    int waited;
    int release_wait;

    previous = active_epoch;
    loaded = !previous;
    expect_epoch = loaded;
    route_index = 0;
    route_limit = table_words;
    writes_seen = 0;
    beats_read = 0;
    done_pulses = 0;
    error_pulses = 0;
    next_read_addr = IMAGE_BASE;

    // First load, with packets of the active epoch in flight throughout
    @(posedge clk);
    slice_epoch_busy[0][previous] <= 1'b1;
    table_addr <= IMAGE_BASE;
    table_len <= length;
    table_start <= 1'b1;
    @(posedge clk);
    table_start <= 1'b0;

    // Hold the start high from the middle of the load, so that the first idle
    // cycle takes it
    wait (writes_seen != 0);
    @(posedge clk);
    table_start <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES / 4) $fatal(1, "epoch_handover: first load never finished");
    end while (!load_done_pulse);
    table_start <= 1'b0;

    if (load_result !== 4'd1 || active_epoch !== loaded || error_pulses != 0)
      fail("epoch_handover: first load not good");
    if (route_index != table_words) begin
      fail($sformatf(
           "epoch_handover: first load wrote %0d words, expected %0d", route_index, table_words));
    end

    // The second load targets the previous epoch, still held by its packets.
    // Packets of the new active epoch start a few cycles later.
    expect_epoch = previous;
    route_index = 0;
    writes_seen = 0;
    beats_read = 0;
    next_read_addr = IMAGE_BASE;
    tables_before = snapshot();
    previous_valid = epoch_image_valid[previous];
    for (int unsigned c = 0; c < HOLD_CYCLES; c++) begin
      @(posedge clk);
      if (c == 3) slice_epoch_busy[0][loaded] <= 1'b1;
      if (!load_busy) fail("epoch_handover: second load not busy while its epoch is held");
      if (host_arvalid) fail("epoch_handover: read issued while the target epoch is held");
      if (table_write.valid && table_write.epoch == previous) begin
        fail($sformatf(
             "epoch_handover: table word %0d written into the held epoch", table_write.word));
      end
      if (epoch_image_valid[previous] !== previous_valid)
        fail("epoch_handover: image valid of the held epoch changed");
    end
    foreach (seeds[e, d, l]) begin
      if (seeds[e][d][l] !== tables_before.seeds[e][d][l])
        fail("epoch_handover: seeds changed while the target epoch was held");
    end
    foreach (port_ranges[e, r]) begin
      if (port_ranges[e][r] !== tables_before.ranges[e][r])
        fail("epoch_handover: port ranges changed while the target epoch was held");
    end

    // Counted from here, away from the first done pulse
    done_pulses  = 0;
    error_pulses = 0;

    // Release the previous epoch. Reads must start at once, although the
    // active epoch stays busy.
    slice_epoch_busy[0][previous] <= 1'b0;
    release_wait = 0;
    do begin
      @(posedge clk);
      release_wait++;
    end while (!host_arvalid && release_wait <= RELEASE_CYCLES);
    if (!host_arvalid) begin
      fail($sformatf("epoch_handover: no read %0d cycles after the release", RELEASE_CYCLES));
    end

    waited = 0;
    while (load_busy || done_pulses + error_pulses == 0) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES / 4) $fatal(1, "epoch_handover: second load never finished");
    end
    repeat (2) @(posedge clk);
    slice_epoch_busy[0][loaded] <= 1'b0;

    if (load_result !== 4'd1 || done_pulses != 1 || error_pulses != 0) begin
      fail($sformatf(
           "epoch_handover: second load gave result %0d, %0d done and %0d error pulses",
           load_result,
           done_pulses,
           error_pulses
           ));
    end
    if (route_index != table_words || writes_seen != table_words) begin
      fail($sformatf(
           "epoch_handover: second load wrote %0d words, expected %0d", writes_seen, table_words));
    end
    if (beats_read != words) begin
      fail($sformatf("epoch_handover: %0d beats read, expected %0d", beats_read, words));
    end
    if (active_epoch !== previous || !image_valid) fail("epoch_handover: epoch after the load");
    for (int d = 0; d < HASHED_DETECTORS; d++) begin
      for (int l = 0; l < MAX_LEVELS; l++) begin
        if (seeds[previous][d][l] !== image[seed_word+2*d+l/4][32*(l%4)+:32])
          fail($sformatf("epoch_handover: seed %0d/%0d", d, l));
      end
    end
    $display("epoch_handover: %0d writes, %0d beats, reads %0d cycles after the release",
             writes_seen, beats_read, release_wait);
  endtask

  initial begin
    int unsigned words;
    int unsigned length;
    int unsigned table_words;
    string test_name;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    table_addr = '0;
    table_len = '0;
    table_start = 1'b0;
    foreach (slice_epoch_busy[s]) slice_epoch_busy[s] = '0;
    begin
      logic [31:0] crc;
      string check;
      crc   = 32'hFFFF_FFFF;
      check = "123456789";
      for (int i = 0; i < check.len(); i++) crc = crc32_byte(crc, check[i]);
      if (~crc != 32'hCBF4_3926) $fatal(1, "testbench CRC-32 self-check failed");
    end

    build_image();
    words = image.size();
    length = 16 * words;
    table_words = routes.size();
    $display("image of %0d words, %0d table words", words, table_words);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (load_result !== 4'd0 || active_epoch !== 1'b0 || image_valid !== 1'b0 || load_busy)
      fail("state after reset");

    if ($value$plusargs("test=%s", test_name) && test_name == "epoch_handover") begin
      place_image(IMAGE_BASE);
      run_epoch_handover(length, table_words, words);
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // Good image into epoch 1, then a second one into epoch 0
    place_image(IMAGE_BASE);
    run_load("good_first", length, 1, table_words, words, 1, 1);
    build_image();
    place_image(IMAGE_BASE);
    run_load("good_second", length, 1, table_words, words, 1, 1);

    // Bad CRC: every word is written, the idle epoch loses its image
    build_image();
    image[words/2][77] ^= 1'b1;
    place_image(IMAGE_BASE);
    run_load("bad_crc", length, 5, table_words, words, 1, 1);

    // Header faults, each alone, nothing written
    build_image();
    image[0][5] ^= 1'b1;
    seal_image();
    place_image(IMAGE_BASE);
    run_load("bad_magic", length, 2, 0, -1, 0, 0);
    build_image();
    image[0][39:32] = 8'd1;
    seal_image();
    place_image(IMAGE_BASE);
    run_load("bad_version", length, 2, 0, -1, 0, 0);
    build_image();
    image[0][47:40] = ~CONFIG_ID;
    seal_image();
    place_image(IMAGE_BASE);
    run_load("bad_config", length, 3, 0, -1, 0, 0);
    build_image();
    image[1][23:16] = image[1][23:16] + 8'd1;
    seal_image();
    place_image(IMAGE_BASE);
    run_load("bad_geometry", length, 3, 0, -1, 0, 0);
    build_image();
    image[0][95:64] = image[0][95:64] + 32'd16;
    seal_image();
    place_image(IMAGE_BASE);
    run_load("bad_length", length, 4, 0, -1, 0, 0);

    // TABLE_LEN off: only the two header words that decide are read, or
    // nothing when TABLE_LEN cannot hold them or is not whole words
    build_image();
    place_image(IMAGE_BASE);
    run_load("truncated", length - 16, 4, 0, 2, 0, 0);
    run_load("too_short", 16, 4, 0, 0, 0, 0);
    run_load("not_whole_words", length + 8, 4, 0, 0, 0, 0);

    // Host read errors, in the body and in the header
    build_image();
    place_image(IMAGE_BASE);
    error_word[(IMAGE_BASE>>4)+longint'(routes[100].image_word)] = 1'b1;
    run_load("read_error_body", length, 6, 100, -1, 1, 0);
    build_image();
    place_image(IMAGE_BASE);
    error_word[(IMAGE_BASE>>4)+1] = 1'b1;
    run_load("read_error_header", length, 6, 0, -1, 0, 0);

    // A load waits while a slice still uses the idle epoch
    build_image();
    place_image(IMAGE_BASE);
    slice_epoch_busy[SLICES-1][!active_epoch] = 1'b1;
    fork
      run_load("wait_busy_epoch", length, 1, table_words, words, 1, 0);
      begin
        repeat (400) begin
          @(posedge clk);
          if (host_arvalid || table_write.valid) fail("load started while its epoch was busy");
        end
        if (!load_busy) fail("load not busy while waiting");
        slice_epoch_busy[SLICES-1] = '0;
      end
    join

    // Reset in the middle of a load, then a load in the first cycle after it
    build_image();
    place_image(IMAGE_BASE);
    next_read_addr = IMAGE_BASE;
    expect_epoch = !active_epoch;
    route_index = 0;
    route_limit = table_words;
    fork
      begin
        @(posedge clk);
        table_addr  <= IMAGE_BASE;
        table_len   <= length;
        table_start <= 1'b1;
        @(posedge clk);
        table_start <= 1'b0;
      end
      begin
        repeat (table_words / 2) @(posedge clk);
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    if (active_epoch !== 1'b0 || image_valid !== 1'b0 || image_gen !== '0 || load_busy)
      fail("state after reset in a load");
    run_load("after_reset", length, 1, table_words, words, 1, 0);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
