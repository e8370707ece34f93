// Scan engine and chain resolver smoke test against byte-search results
module tb_engine;
  import mgd_pkg::*;
  import mgd_engine_pkg::*;

  string data_dir = "dv/unit/engine/data";
  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned MAX_EVENTS = 1 << 17;
  int unsigned watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT

  logic job_valid;
  logic job_ready;
  scan_job_t job;
  logic active_epoch;
  logic [IMAGE_GEN_W-1:0] epoch_image_gen[EPOCHS];
  logic job_credit;
  logic job_pop;
  logic carry_mismatch_pulse;
  logic buffer_read_valid;
  logic [CELL_W-1:0] buffer_read_cell;
  logic buffer_read_urgent;
  logic buffer_read_ready;
  logic buffer_data_valid;
  logic [DATA_W-1:0] buffer_data;
  logic [CELL_W-1:0] buffer_data_next;
  table_write_t table_write;
  logic [SEED_W-1:0] seeds[HASHED_DETECTORS][EPOCHS][MAX_LEVELS];
  logic [SEED_W-1:0] suffix_seeds[3][EPOCHS][MAX_LEVELS];
  scan_meta_t window_meta;
  scan_context_t window_context;
  scan_tail_t window_tail;
  lane_detect_t [LANES-1:0] detect;
  logic scan_valid;
  logic scan_first;
  logic scan_last;
  scan_packet_t scan_packet;
  lane_event_t [EVENTS_PER_CYCLE-1:0] scan_events;
  logic carry_valid;
  pkt_id_t carry_id;
  job_tag_t carry_tag;
  carry_t carry;
  logic scan_done_pulse;
  logic [15:0] scan_overhead;

  always_comb begin
    for (int j = 0; j < 3; j++) begin
      suffix_seeds[j] = seeds[int'(TABLE_SUFFIX1)+j];
    end
  end

  logic [EPOCHS-1:0] epoch_busy;
`ifndef ENGINE_SLICE
  logic verdict_pop;
  logic verdict_epoch;
`endif

`ifdef ENGINE_SLICE
  // Whole slice: the monitor reads the resolver outputs inside it
  logic [SEED_W-1:0] slice_seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
  port_range_t port_ranges[EPOCHS][PORT_RANGES];
  logic verdict_valid;
  logic verdict_ready;
  verdict_t verdict;
  logic verdict_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] verdict_unrecorded;

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      for (int d = 0; d < HASHED_DETECTORS; d++) begin
        for (int l = 0; l < MAX_LEVELS; l++) slice_seeds[e][d][l] = seeds[d][e][l];
      end
      for (int r = 0; r < PORT_RANGES; r++) port_ranges[e][r] = '0;
    end
  end

  mgd_engine_slice u_slice (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid               (job_valid),
      .job_ready               (job_ready),
      .job_credit              (job_credit),
      .job                     (job),
      .active_epoch            (active_epoch),
      .epoch_image_gen         (epoch_image_gen),
      .epoch_busy              (epoch_busy),
      .table_write             (table_write),
      .seeds                   (slice_seeds),
      .port_ranges             (port_ranges),
      .buffer_read_valid       (buffer_read_valid),
      .buffer_read_cell        (buffer_read_cell),
      .buffer_read_urgent      (buffer_read_urgent),
      .buffer_read_ready       (buffer_read_ready),
      .buffer_data_valid       (buffer_data_valid),
      .buffer_data             (buffer_data),
      .buffer_data_next        (buffer_data_next),
      .verdict_valid           (verdict_valid),
      .verdict_ready           (verdict_ready),
      .verdict                 (verdict),
      .carry_valid             (carry_valid),
      .carry_id                (carry_id),
      .carry_tag               (carry_tag),
      .carry                   (carry),
      .carry_mismatch_pulse    (carry_mismatch_pulse),
      .scan_done_pulse         (scan_done_pulse),
      .scan_overhead           (scan_overhead),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded      (verdict_unrecorded)
  );

  assign scan_valid  = u_slice.scan_valid;
  assign scan_first  = u_slice.scan_first;
  assign scan_last   = u_slice.scan_last;
  assign scan_packet = u_slice.scan_packet;
  assign scan_events = u_slice.scan_events;
`else
  mgd_scan_engine u_scan_engine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job                 (job),
      .active_epoch        (active_epoch),
      .epoch_image_gen     (epoch_image_gen),
      .job_pop             (job_pop),
      .carry_mismatch_pulse(carry_mismatch_pulse),
      .buffer_read_valid   (buffer_read_valid),
      .buffer_read_cell    (buffer_read_cell),
      .buffer_read_urgent  (buffer_read_urgent),
      .buffer_read_ready   (buffer_read_ready),
      .buffer_data_valid   (buffer_data_valid),
      .buffer_data         (buffer_data),
      .buffer_data_next    (buffer_data_next),
      .verdict_pop         (verdict_pop),
      .verdict_epoch       (verdict_epoch),
      .epoch_busy          (epoch_busy),
      .table_write         (table_write),
      .chunk_seeds         (seeds[int'(TABLE_CHUNK)]),
      .short2_seeds        (seeds[int'(TABLE_SHORT2)]),
      .short3_seeds        (seeds[int'(TABLE_SHORT3)]),
      .window_meta         (window_meta),
      .window_context      (window_context),
      .window_tail         (window_tail),
      .detect              (detect)
  );

  mgd_chain_resolver u_resolver (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_meta    (window_meta),
      .window_context (window_context),
      .window_tail    (window_tail),
      .detect         (detect),
      .table_write    (table_write),
      .pair_seeds     (seeds[int'(TABLE_PAIR)]),
      .output_seeds   (seeds[int'(TABLE_OUTPUT)]),
      .suffix_seeds   (suffix_seeds),
      .scan_valid     (scan_valid),
      .scan_first     (scan_first),
      .scan_last      (scan_last),
      .scan_packet    (scan_packet),
      .scan_events    (scan_events),
      .carry_valid    (carry_valid),
      .carry_id       (carry_id),
      .carry_tag      (carry_tag),
      .carry          (carry),
      .scan_done_pulse(scan_done_pulse),
      .scan_overhead  (scan_overhead)
  );

`endif

  // ---------------------------------------------------------------------------
  // Input files

  int unsigned job_count;
  scan_job_t jobs[MAX_JOBS];
  int unsigned expect_count[MAX_JOBS];
  int unsigned expect_first[MAX_JOBS];
  logic expect_mismatch[MAX_JOBS];
  carry_t expect_carry[MAX_JOBS];
  logic expect_carry_en[MAX_JOBS];
  logic [SIG_ID_W-1:0] expect_sig[MAX_EVENTS];
  logic [PKT_LEN_W-1:0] expect_end[MAX_EVENTS];
  logic [RULE_W-1:0] expect_rule[MAX_EVENTS];
  logic [RULE_W-1:0] sig_rule[EPOCHS][SIGNATURES];
  logic [TABLE_WORD_W-1:0] table_words[logic [36:0]];
  logic job_epoch[MAX_JOBS];
  logic [DATA_W-1:0] cell_data[CELLS];
  logic [CELL_W-1:0] cell_next[CELLS];

  function automatic int open_data(input string name);
    int fd;
    string line;
    fd = $fopen({data_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    void'($fgets(line, fd));
    return fd;
  endfunction

  task automatic read_files();
    int fd;
    int n;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    logic [511:0] wide;
    logic [127:0] word;
    int unsigned event_index;

    fd = open_data("tables.hex");
    while (!$feof(
        fd
    )) begin
      int unsigned e;
      n = $fscanf(fd, "%h %h %h %h %h\n", e, a, b, c, word);
      if (n == 5) table_words[{e[0], a[3:0], b[3:0], c[27:0]}] = word;
    end
    $fclose(fd);

    fd = open_data("seeds.hex");
    for (int e = 0; e < EPOCHS; e++) begin
      for (int d = 0; d < HASHED_DETECTORS; d++) begin
        for (int l = 0; l < MAX_LEVELS; l++) begin
          n = $fscanf(fd, "%h", a);
          seeds[d][e][l] = a;
        end
      end
    end
    $fclose(fd);

    fd = open_data("cells.hex");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h\n", a, b, wide);
      if (n == 3) begin
        cell_data[a] = wide;
        cell_next[a] = CELL_W'(b);
      end
    end
    $fclose(fd);

    fd = open_data("jobs.hex");
    n  = $fscanf(fd, "%h", job_count);
    for (int j = 0; j < int'(job_count); j++) begin
      scan_job_t v;
      int unsigned f[9];
      int unsigned carry_f[5];
      int unsigned lane_f[16];
      for (int i = 0; i < 9; i++) n = $fscanf(fd, "%h", f[i]);
      for (int i = 0; i < 5; i++) n = $fscanf(fd, "%h", carry_f[i]);
      for (int i = 0; i < 16; i++) n = $fscanf(fd, "%h", lane_f[i]);
      n = $fscanf(fd, "%h", a);
      job_epoch[j] = a[0];
      v = '0;
      v.id.head = CELL_W'(f[0]);
      v.id.gen = PKT_GEN_W'(f[1]);
      v.tag = job_tag_t'(j);
      v.payload_offset = PKT_LEN_W'(f[2]);
      v.payload_len = PKT_LEN_W'(f[3]);
      v.protocols = 2'(f[4]);
      v.src_port = 16'(f[5]);
      v.dst_port = 16'(f[6]);
      v.tcp_seq = f[7];
      v.carry_out_en = f[8][0];
      v.carry_in.valid = carry_f[0][0];
      v.carry_in.image_gen = IMAGE_GEN_W'(carry_f[1]);
      v.carry_in.next_seq = carry_f[2];
      v.carry_in.byte_count = 2'(carry_f[3]);
      v.carry_in.bytes = 24'(carry_f[4]);
      for (int k = 0; k < LANES; k++) begin
        v.carry_in.lanes[k].state_valid = lane_f[4*k][0];
        v.carry_in.lanes[k].state = STATE_W'(lane_f[4*k+1]);
        v.carry_in.lanes[k].last_chunk_valid = lane_f[4*k+2][0];
        v.carry_in.lanes[k].last_chunk = CHUNK_ADDR_W'(lane_f[4*k+3]);
      end
      jobs[j] = v;
    end
    $fclose(fd);

    fd = open_data("rules.hex");
    for (int e = 0; e < EPOCHS; e++) begin
      n = $fscanf(fd, "%h", a);
      epoch_image_gen[e] = IMAGE_GEN_W'(a);
    end
    for (int e = 0; e < EPOCHS; e++) begin
      n = $fscanf(fd, "%h", c);
      for (int i = 0; i < int'(c); i++) begin
        logic [63:0] rule;
        n = $fscanf(fd, "%h %h %h", b, a, rule);
        sig_rule[e][a] = RULE_W'(rule);
      end
    end
    $fclose(fd);

    fd = open_data("expect.hex");
    event_index = 0;
    for (int j = 0; j < int'(job_count); j++) begin
      int unsigned f[7];
      int unsigned lane_f[16];
      carry_t v;
      for (int i = 0; i < 7; i++) n = $fscanf(fd, "%h", f[i]);
      for (int i = 0; i < 16; i++) n = $fscanf(fd, "%h", lane_f[i]);
      expect_count[j] = f[0];
      expect_carry_en[j] = f[1][0];
      expect_mismatch[j] = f[2][0];
      v = '0;
      v.valid = 1'b1;
      v.image_gen = IMAGE_GEN_W'(f[6]);
      v.next_seq = f[3];
      v.byte_count = 2'(f[4]);
      v.bytes = 24'(f[5]);
      for (int k = 0; k < LANES; k++) begin
        v.lanes[k].state_valid = lane_f[4*k][0];
        v.lanes[k].state = STATE_W'(lane_f[4*k+1]);
        v.lanes[k].last_chunk_valid = lane_f[4*k+2][0];
        v.lanes[k].last_chunk = CHUNK_ADDR_W'(lane_f[4*k+3]);
      end
      expect_carry[j] = v;
      expect_first[j] = event_index;
      for (int i = 0; i < int'(f[0]); i++) begin
        n = $fscanf(fd, "%h %h", a, b);
        expect_sig[event_index] = SIG_ID_W'(a);
        expect_end[event_index] = PKT_LEN_W'(b);
        expect_rule[event_index] = sig_rule[job_epoch[j]][a];
        event_index++;
      end
    end
    $fclose(fd);
    $display("read %0d jobs, %0d expected events, %0d table words", job_count, event_index,
             table_words.num());
  endtask

  // ---------------------------------------------------------------------------
  // Table load, every word of both epochs

  function automatic int unsigned addr_width(input int unsigned table_index);
    case (table_index)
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

  // Words of the tables after the hashed detectors, from short 1 on
  function automatic int unsigned plain_words(input int unsigned index);
    case (index)
      0: return 256;
      1: return STATES;
      2: return RANGES;
      3: return STATE_LIST_ENTRIES;
      4: return SUFFIX1_LIST_ENTRIES;
      5: return SUFFIX2_LIST_ENTRIES;
      default: return SUFFIX3_LIST_ENTRIES;
    endcase
  endfunction

  task automatic write_word(input int unsigned epoch, input int unsigned table_index,
                            input int unsigned section, input int unsigned word);
    logic [36:0] key;
    key = {1'(epoch), 4'(table_index), 4'(section), 28'(word)};
    table_write.valid <= 1'b1;
    table_write.epoch <= 1'(epoch);
    table_write.table_id <= table_id_e'(table_index);
    table_write.section <= 4'(section);
    table_write.word <= TABLE_WORD_ADDR_W'(word);
    table_write.data <= table_words.exists(key) ? table_words[key] : '0;
    @(posedge clk);
  endtask

  task automatic load_tables();
    for (int e = 0; e < EPOCHS; e++) begin
      for (int d = 0; d < HASHED_DETECTORS; d++) begin
        int unsigned a;
        a = addr_width(d);
        for (int l = 0; l < int'(tribica_levels(a)); l++) begin
          for (int w = 0; w < (1 << (a + 1)) / 32; w++) write_word(e, d, l, w);
        end
        for (int w = 0; w < (1 << a) / 4; w++) write_word(e, d, int'(TABLE_SECTION_LOW), w);
        for (int w = 0; w < (1 << a); w++) write_word(e, d, int'(TABLE_SECTION_ITEMS), w);
      end
      for (int t = 0; t < 7; t++) begin
        for (int w = 0; w < int'(plain_words(t)); w++) begin
          write_word(e, int'(TABLE_SHORT1) + t, int'(TABLE_SECTION_ITEMS), w);
        end
      end
    end
    table_write <= '0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Packet buffer model: random grant delay, at most 11 cycles once urgent

  int unsigned read_wait;
  int unsigned urgent_wait;
  logic [CELL_W-1:0] read_pipe_cell[BUFFER_READ_LATENCY];
  logic read_pipe_valid[BUFFER_READ_LATENCY];

  int unsigned grant_roll;

  always_ff @(posedge clk) begin
    grant_roll <= $urandom_range(0, 99);
  end

  // With +slow_buffer every urgent read waits the full bound and other reads wait long
  logic slow_buffer;

  initial slow_buffer = $test$plusargs("slow_buffer");

  always_comb begin
    if (buffer_read_urgent) begin
      buffer_read_ready = (urgent_wait >= 10) || (!slow_buffer && (grant_roll < 30));
    end else if (slow_buffer) begin
      buffer_read_ready = buffer_read_valid && (read_wait >= 60);
    end else begin
      buffer_read_ready = buffer_read_valid && ((read_wait >= 25) || (grant_roll < 15));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wait   <= 0;
      urgent_wait <= 0;
      for (int i = 0; i < BUFFER_READ_LATENCY; i++) read_pipe_valid[i] <= 1'b0;
    end else begin
      read_wait <= (buffer_read_valid && !buffer_read_ready) ? read_wait + 1 : 0;
      urgent_wait <= (buffer_read_urgent && !buffer_read_ready) ? urgent_wait + 1 : 0;
      read_pipe_valid[0] <= buffer_read_valid && buffer_read_ready;
      read_pipe_cell[0] <= buffer_read_cell;
      for (int i = 1; i < BUFFER_READ_LATENCY; i++) begin
        read_pipe_valid[i] <= read_pipe_valid[i-1];
        read_pipe_cell[i]  <= read_pipe_cell[i-1];
      end
      if (buffer_read_urgent && urgent_wait > 11) begin
        $fatal(1, "urgent read waited %0d cycles", urgent_wait);
      end
    end
  end

  assign buffer_data_valid = read_pipe_valid[BUFFER_READ_LATENCY-1];
  assign buffer_data = cell_data[read_pipe_cell[BUFFER_READ_LATENCY-1]];
  assign buffer_data_next = cell_next[read_pipe_cell[BUFFER_READ_LATENCY-1]];

  // ---------------------------------------------------------------------------
  // Job driver

  int unsigned jobs_sent;
  int unsigned gap;
  logic tables_loaded = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || !tables_loaded) begin
      jobs_sent <= 0;
      job_valid <= 1'b0;
      active_epoch <= 1'b0;
      gap <= 0;
    end else begin
      if (job_valid && job_ready) begin
        jobs_sent <= jobs_sent + 1;
      end
      if (!job_valid || job_ready) begin
        int unsigned next;
        next = jobs_sent + ((job_valid && job_ready) ? 1 : 0);
        if (next < job_count && $urandom_range(0, 99) < 70) begin
          job_valid <= 1'b1;
          job <= jobs[next];
          active_epoch <= job_epoch[next];
        end else begin
          job_valid <= 1'b0;
        end
      end
    end
  end

`ifndef ENGINE_SLICE
  // Verdicts leave at random some cycles after the last events of their
  // packet, so the engine's reservations fill and hold back scan starts
  logic leave_epochs[$];
  int unsigned leave_busy_count[EPOCHS];

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_epochs.delete();
      verdict_pop <= 1'b0;
      verdict_epoch <= 1'b0;
    end else begin
      if (scan_valid && scan_last) leave_epochs.push_back(scan_packet.epoch);
      if (leave_epochs.size() != 0 && $urandom_range(0, 99) < 50) begin
        verdict_pop <= 1'b1;
        verdict_epoch <= leave_epochs.pop_front();
      end else begin
        verdict_pop <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < EPOCHS; e++) leave_busy_count[e] <= 0;
    end else begin
      for (int e = 0; e < EPOCHS; e++) begin
        if (epoch_busy[e] != (leave_busy_count[e] != 0)) begin
          $fatal(1, "epoch_busy[%0d] is %0b with %0d packets", e, epoch_busy[e],
                 leave_busy_count[e]);
        end
        leave_busy_count[e] <= leave_busy_count[e] +
            ((job_valid && job_ready && active_epoch == 1'(e)) ? 1 : 0) -
            ((verdict_pop && verdict_epoch == 1'(e)) ? 1 : 0);
      end
    end
  end
`endif

`ifdef ENGINE_SLICE
  // Verdicts in packet order, with the epoch each job was stamped with
  logic take_epoch[MAX_JOBS];
  int unsigned takes;
  int unsigned verdicts;
  int unsigned busy_count[EPOCHS];

  always_ff @(posedge clk) begin
    verdict_ready <= ($urandom_range(0, 99) < 60);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      takes <= 0;
      verdicts <= 0;
      for (int e = 0; e < EPOCHS; e++) busy_count[e] <= 0;
    end else begin
      for (int e = 0; e < EPOCHS; e++) begin
        if (epoch_busy[e] != (busy_count[e] != 0)) begin
          $fatal(1, "epoch_busy[%0d] is %0b with %0d packets", e, epoch_busy[e], busy_count[e]);
        end
      end
      if (job_valid && job_ready) begin
        take_epoch[takes] <= active_epoch;
        takes <= takes + 1;
      end
      if (verdict_valid && verdict_ready) begin
        if (verdict.id != jobs[verdicts].id || verdict.epoch != take_epoch[verdicts] ||
            verdict.epoch != job_epoch[verdicts] ||
            verdict.image_gen != epoch_image_gen[job_epoch[verdicts]] ||
            verdict.carry_mismatch != expect_mismatch[verdicts] ||
            int'(verdict.occurrences) != int'(expect_count[verdicts])) begin
          $fatal(1, "verdict %0d: id, epoch, image generation, mismatch or occurrences differ",
                 verdicts);
        end
        verdicts <= verdicts + 1;
      end
      for (int e = 0; e < EPOCHS; e++) begin
        busy_count[e] <= busy_count[e] +
            ((job_valid && job_ready && active_epoch == 1'(e)) ? 1 : 0) -
            ((verdict_valid && verdict_ready && verdict.epoch == 1'(e)) ? 1 : 0);
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Monitor

  int unsigned packet;
  int unsigned seen;
  int unsigned scan_cycles;
  int unsigned mismatches;
  int unsigned expect_mismatches;
  int signed overhead_value;
  int unsigned overhead_checked;
  int unsigned events_checked;
  logic in_packet;

  function automatic int unsigned stream_length(input int unsigned index);
    scan_job_t j;
    j = jobs[index];
    if (expect_mismatch[index] || !j.carry_in.valid) return int'(j.payload_len);
    return int'(j.payload_len) + int'(j.carry_in.byte_count);
  endfunction

  task automatic check_event(input lane_event_t got);
    int unsigned index;
    index = expect_first[packet] + seen;
    if (seen >= expect_count[packet]) begin
      $fatal(1, "packet %0d: extra event sig %0d end %0d", packet, got.evt.sig, got.evt.end_offset);
    end
    if (got.evt.sig != expect_sig[index] || got.evt.end_offset != expect_end[index] ||
        got.rule != expect_rule[index]) begin
      $fatal(1, "packet %0d event %0d: got sig %0d end %0d, expected sig %0d end %0d%s", packet,
             seen, got.evt.sig, got.evt.end_offset, expect_sig[index], expect_end[index],
             (got.rule != expect_rule[index]) ? " (rule differs)" : "");
    end
    seen++;
    events_checked++;
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet <= 0;
      in_packet <= 1'b0;
      mismatches <= 0;
      overhead_checked <= 0;
    end else begin
      if (carry_mismatch_pulse) mismatches <= mismatches + 1;

      if (in_packet && !scan_valid) begin
        $fatal(1, "packet %0d: scan stalled inside the packet", packet);
      end

      if (scan_valid) begin
        scan_job_t   j;
        int unsigned length;
        j = jobs[packet];
        if (scan_first) begin
          if (in_packet) $fatal(1, "packet %0d: first before last", packet);
          if (scan_packet.id != j.id || scan_packet.payload_len != j.payload_len ||
              scan_packet.carry_mismatch != expect_mismatch[packet] ||
              scan_packet.epoch != job_epoch[packet] ||
              scan_packet.image_gen != epoch_image_gen[job_epoch[packet]]) begin
            $fatal(1, "packet %0d: scan_packet fields differ", packet);
          end
          seen = 0;
          scan_cycles = 0;
          in_packet <= 1'b1;
        end
        scan_cycles++;
        for (int i = 0; i < EVENTS_PER_CYCLE; i++) begin
          if (scan_events[i].valid) check_event(scan_events[i]);
        end
        if (scan_last) begin
          length = stream_length(packet);
          if (seen != expect_count[packet]) begin
            $fatal(1, "packet %0d: %0d events, expected %0d", packet, seen, expect_count[packet]);
          end
          if (scan_cycles != ((length == 0) ? 1 : (length + 3) / 4)) begin
            $fatal(1, "packet %0d: %0d scan cycles for %0d stream bytes", packet, scan_cycles,
                   length);
          end
          if (carry_valid != expect_carry_en[packet]) begin
            $fatal(1, "packet %0d: carry_valid %0b", packet, carry_valid);
          end
          if (carry_valid && (carry != expect_carry[packet] || carry_id != j.id
              || carry_tag != j.tag)) begin
            $display("got      %p", carry);
            $display("expected %p", expect_carry[packet]);
            $fatal(1, "packet %0d: carry-out differs", packet);
          end
          // Scan overhead, the same for every stream, the empty one included
          if (overhead_checked == 0) overhead_value = int'(scan_overhead);
          else if (int'(scan_overhead) != overhead_value) begin
            $fatal(1, "packet %0d: scan overhead %0d, earlier %0d", packet, scan_overhead,
                   overhead_value);
          end
          overhead_checked <= overhead_checked + 1;
          in_packet <= 1'b0;
          packet <= packet + 1;
        end
      end else if (carry_valid) begin
        $fatal(1, "carry_valid outside a last scan cycle");
      end

      if (scan_done_pulse != (scan_valid && scan_last)) begin
        $fatal(1, "scan_done_pulse out of step with the last scan cycle");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    table_write = '0;
    events_checked = 0;
    void'($value$plusargs("data=%s", data_dir));
    read_files();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    load_tables();
    tables_loaded = 1'b1;
    if ($test$plusargs("reset_mid")) begin
      // Reset in the middle of a packet, then run every job again from the start
      wait (packet == job_count / 2);
      repeat ($urandom_range(1, 40)) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      $display("reset under traffic, jobs restart");
    end
    wait (packet == job_count);
`ifdef ENGINE_SLICE
    wait (verdicts == job_count);
`endif
    repeat (20) @(posedge clk);
    expect_mismatches = 0;
    for (int j = 0; j < int'(job_count); j++) expect_mismatches += int'(expect_mismatch[j]);
    if (mismatches != expect_mismatches) begin
      $fatal(1, "%0d carry mismatches, expected %0d", mismatches, expect_mismatches);
    end
    if (overhead_checked != job_count) begin
      $fatal(1, "%0d scan done pulses for %0d packets", overhead_checked, job_count);
    end
    $display("%0d packets, %0d events checked, scan overhead %0d cycles", job_count,
             events_checked, overhead_value);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    void'($value$plusargs("watchdog=%d", watchdog));
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog: %0d of %0d packets after %0d cycles", packet, job_count, watchdog);
  end

endmodule
