// Engine slice testbench
//
// The reference model writes two table images, the buffer cells, the jobs and
// every expected verdict and carry-out (dv/unit/slice/gen_slice.py). We load
// the tables through table_write, serve buffer reads with random grants, offer
// the jobs, and compare each verdict and carry with the model. The scan
// overhead must be the same for every packet.
module tb_engine_slice;
  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_WRITES = 1 << 17;
  localparam int unsigned MAX_JOBS = 2048;
  localparam int unsigned META_WORDS = 14;
  localparam int unsigned WRITE_W = TABLE_WORD_W + TABLE_WORD_ADDR_W + 8;
  localparam int unsigned JOB_W = $bits(scan_job_t);
  localparam int unsigned VERDICT_W = $bits(verdict_t);
  localparam int unsigned CARRY_W = $bits(carry_t);
  localparam int unsigned ID_W = $bits(pkt_id_t);
  localparam int unsigned CONTROL_W = 32;
  localparam int unsigned CELL_ENTRY_W = DATA_W + CELL_W;
  localparam int unsigned PORT_RANGE_W = $bits(port_range_t);
  localparam int unsigned SEED_WORDS = HASHED_DETECTORS * MAX_LEVELS;
  localparam int unsigned GRANT_WAIT_LIMIT = 6;
  localparam int unsigned BUSY_SETTLE_CYCLES = 2;
  localparam int unsigned DRAIN_CYCLES = 64;

  // Job control bits, as the generator writes them
  localparam int unsigned CTRL_DRAIN = 0;
  localparam int unsigned CTRL_LOAD = 1;
  localparam int unsigned CTRL_SWITCH = 2;

  // Meta word order
  localparam int unsigned META_JOBS = 0;
  localparam int unsigned META_CARRIES = 1;
  localparam int unsigned META_WRITES0 = 2;
  localparam int unsigned META_WRITES1 = 3;
  localparam int unsigned META_MISMATCHES = 4;
  localparam int unsigned META_UNRECORDED = 5;
  localparam int unsigned META_GRANT_PERCENT = 6;
  localparam int unsigned META_VERDICT_PERCENT = 7;
  localparam int unsigned META_GEN0 = 8;
  localparam int unsigned META_GEN1 = 9;
  localparam int unsigned META_JOB_W = 10;
  localparam int unsigned META_VERDICT_W = 11;
  localparam int unsigned META_CARRY_W = 12;
  localparam int unsigned META_HANDOVERS = 13;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic job_valid;
  logic job_ready;
  logic job_credit;
  scan_job_t job;
  logic active_epoch;
  logic [IMAGE_GEN_W-1:0] epoch_image_gen[EPOCHS];
  logic [EPOCHS-1:0] epoch_busy;
  table_write_t table_write;
  logic [SEED_W-1:0] seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
  port_range_t port_ranges[EPOCHS][PORT_RANGES];
  logic buffer_read_valid;
  logic [CELL_W-1:0] buffer_read_cell;
  logic buffer_read_urgent;
  logic buffer_read_ready;
  logic buffer_data_valid;
  logic [DATA_W-1:0] buffer_data;
  logic [CELL_W-1:0] buffer_data_next;
  logic verdict_valid;
  logic verdict_ready;
  verdict_t verdict;
  logic carry_valid;
  pkt_id_t carry_id;
  job_tag_t carry_tag;
  carry_t carry;
  logic carry_mismatch_pulse;
  logic scan_done_pulse;
  logic [15:0] scan_overhead;
  logic verdict_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] verdict_unrecorded;

  mgd_engine_slice dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_credit(job_credit),
      .job(job),
      .active_epoch(active_epoch),
      .epoch_image_gen(epoch_image_gen),
      .epoch_busy(epoch_busy),
      .table_write(table_write),
      .seeds(seeds),
      .port_ranges(port_ranges),
      .buffer_read_valid(buffer_read_valid),
      .buffer_read_cell(buffer_read_cell),
      .buffer_read_urgent(buffer_read_urgent),
      .buffer_read_ready(buffer_read_ready),
      .buffer_data_valid(buffer_data_valid),
      .buffer_data(buffer_data),
      .buffer_data_next(buffer_data_next),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict(verdict),
      .carry_valid(carry_valid),
      .carry_id(carry_id),
      .carry_tag(carry_tag),
      .carry(carry),
      .carry_mismatch_pulse(carry_mismatch_pulse),
      .scan_done_pulse(scan_done_pulse),
      .scan_overhead(scan_overhead),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded(verdict_unrecorded)
  );

  // Case data
  string case_dir;
  logic [31:0] meta[META_WORDS];
  logic [WRITE_W-1:0] image0_writes[MAX_WRITES];
  logic [WRITE_W-1:0] image1_writes[MAX_WRITES];
  logic [SEED_W-1:0] seed_words0[SEED_WORDS];
  logic [SEED_W-1:0] seed_words1[SEED_WORDS];
  logic [PORT_RANGE_W-1:0] port_words0[PORT_RANGES];
  logic [PORT_RANGE_W-1:0] port_words1[PORT_RANGES];
  logic [CELL_ENTRY_W-1:0] cells[CELLS];
  logic [CONTROL_W+JOB_W-1:0] jobs[MAX_JOBS];
  logic [VERDICT_W-1:0] verdicts[MAX_JOBS];
  logic [VERDICT_W-1:0] verdict_masks[MAX_JOBS];
  logic [ID_W+CARRY_W-1:0] carries[MAX_JOBS];
  logic [CARRY_W-1:0] carry_masks[MAX_JOBS];
  logic [15:0] stream_lengths[MAX_JOBS];

  function automatic void read_case_file(input string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) $fatal(1, "missing %s/%s: run python3 dv/unit/slice/gen_slice.py", case_dir, name);
    $fclose(fd);
  endfunction

  // Scoreboard state
  int unsigned cycle;
  int unsigned job_count;
  int unsigned carry_count;
  int unsigned jobs_taken;
  int unsigned verdicts_seen;
  int unsigned carries_seen;
  int unsigned mismatch_pulses;
  int unsigned scans_done;
  longint unsigned unrecorded_total;
  int unsigned overhead_first;
  bit verdict_presented;
  int unsigned in_flight[EPOCHS];
  int unsigned busy_since[EPOCHS];
  int unsigned errors;
  int unsigned taken_cycle;
  bit load_running;
  int unsigned switch_count;

  // Buffer model: grant, then data two cycles later
  logic grant_roll;
  int unsigned grant_wait;
  logic read_stage_valid[BUFFER_READ_LATENCY-1];
  logic [CELL_W-1:0] read_stage_cell[BUFFER_READ_LATENCY-1];

  assign buffer_read_ready = rst_n && (grant_roll || buffer_read_urgent || grant_wait >= GRANT_WAIT_LIMIT);

  always_ff @(posedge clk) begin
    grant_roll <= ($urandom_range(99) < meta[META_GRANT_PERCENT]);
    verdict_ready <= rst_n && ($urandom_range(99) < meta[META_VERDICT_PERCENT]);
    if (!rst_n || !buffer_read_valid || buffer_read_ready) grant_wait <= 0;
    else grant_wait <= grant_wait + 1;
    read_stage_valid[0] <= rst_n && buffer_read_valid && buffer_read_ready;
    read_stage_cell[0]  <= buffer_read_cell;
    for (int stage = 1; stage < BUFFER_READ_LATENCY - 1; stage++) begin
      read_stage_valid[stage] <= read_stage_valid[stage-1];
      read_stage_cell[stage]  <= read_stage_cell[stage-1];
    end
    buffer_data_valid <= rst_n && read_stage_valid[BUFFER_READ_LATENCY-2];
    buffer_data <= cells[read_stage_cell[BUFFER_READ_LATENCY-2]][DATA_W-1:0];
    buffer_data_next <= cells[read_stage_cell[BUFFER_READ_LATENCY-2]][CELL_ENTRY_W-1:DATA_W];
  end

  // Checks
  function automatic void report_verdict(input verdict_t actual, input verdict_t expected);
    $display("  id        %0d/%0d expected %0d/%0d", actual.id.head, actual.id.gen,
             expected.id.head, expected.id.gen);
    $display("  action    %0d expected %0d, matched %0d expected %0d, prio %0d expected %0d",
             actual.action, expected.action, actual.matched, expected.matched, actual.prio,
             expected.prio);
    $display("  deciding  %0d expected %0d, stat group %0d expected %0d", actual.deciding_sig,
             expected.deciding_sig, actual.stat_group, expected.stat_group);
    $display("  counts    %0d/%0d/%0d expected %0d/%0d/%0d", actual.occurrences, actual.qualifying,
             actual.recorded, expected.occurrences, expected.qualifying, expected.recorded);
    $display("  flags     mismatch %0d expected %0d, epoch %0d expected %0d, gen %h expected %h",
             actual.carry_mismatch, expected.carry_mismatch, actual.epoch, expected.epoch,
             actual.image_gen, expected.image_gen);
    for (int index = 0; index < RECORD_EVENTS; index++) begin
      if (index < int'(expected.recorded) || index < int'(actual.recorded))
        $display(
            "  event %2d  sig %0d end %0d expected sig %0d end %0d",
            index,
            actual.events[index].sig,
            actual.events[index].end_offset,
            expected.events[index].sig,
            expected.events[index].end_offset
        );
    end
  endfunction

  // Carried bytes plus payload, as the model scans them
  function automatic int unsigned stream_bytes(input int unsigned index);
    return 32'(stream_lengths[index]);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > WATCHDOG_CYCLES)
        $fatal(1, "watchdog: %0d cycles, %0d of %0d verdicts", cycle, verdicts_seen, job_count);

      if (job_valid && job_ready) begin
        jobs_taken  <= jobs_taken + 1;
        taken_cycle <= cycle;
      end

      if (verdict_valid && !verdict_presented) begin
        verdict_presented <= 1'b1;
      end
      if (verdict_valid && verdict_ready) begin
        verdict_presented <= 1'b0;
        verdicts_seen <= verdicts_seen + 1;
        if (verdicts_seen >= job_count) begin
          $display("ERROR: verdict %0d beyond the %0d jobs", verdicts_seen, job_count);
          errors++;
        end else if (((verdict ^ verdicts[verdicts_seen]) & verdict_masks[verdicts_seen]) != '0) begin
          report_verdict(verdict, verdict_t'(verdicts[verdicts_seen]));
          $display("ERROR: verdict %0d differs from the model", verdicts_seen);
          errors++;
        end
      end

      if (carry_valid) begin
        carries_seen <= carries_seen + 1;
        if (carries_seen >= carry_count) begin
          $display("ERROR: carry %0d beyond the %0d expected", carries_seen, carry_count);
          errors++;
        end else if (carry_id != pkt_id_t'(carries[carries_seen][ID_W+CARRY_W-1:CARRY_W]) ||
                     carry_tag != job_tag_t'(carry_id.head[$bits(job_tag_t)-1:0]) ||
                     ((carry ^ carries[carries_seen][CARRY_W-1:0]) & carry_masks[carries_seen]) != '0) begin
          $display("ERROR: carry %0d differs from the model: got id %h %h, expected %h",
                   carries_seen, carry_id, carry, carries[carries_seen]);
          errors++;
        end
      end

      if (carry_mismatch_pulse) mismatch_pulses <= mismatch_pulses + 1;
      if (verdict_unrecorded_valid) unrecorded_total <= unrecorded_total + 64'(verdict_unrecorded);
      if (scan_done_pulse) begin
        scans_done <= scans_done + 1;
        if (scans_done == 0) overhead_first <= 32'(scan_overhead);
        else if (scan_overhead != overhead_first[15:0]) begin
          $display(
              "ERROR: scan %0d (stream of %0d bytes) took %0d cycles over ceil(L/4), the first took %0d",
              scans_done, stream_bytes(scans_done), scan_overhead, overhead_first);
          errors++;
        end
      end
    end
  end

  // Job queue credits as the dispatcher counts them: a slice with a credit
  // left must have room for a job. The queue opens in the cycle after reset,
  // before any job can reach it from the dispatcher.
  int credits;
  bit credits_live;

  always @(posedge clk) begin
    if (!rst_n) begin
      credits <= JOB_QUEUE_DEPTH;
      credits_live <= 1'b0;
    end else begin
      automatic int next = credits - int'(job_valid && job_ready) + int'(job_credit);
      credits_live <= 1'b1;
      if (next < 0 || next > int'(JOB_QUEUE_DEPTH)) begin
        $display("ERROR: %0d job queue credits, %0d places", next, JOB_QUEUE_DEPTH);
        errors++;
      end
      if (credits_live && credits > 0 && !job_ready) begin
        $display("ERROR: %0d credits left but the job queue is full", credits);
        errors++;
      end
      credits <= next;
    end
  end

  // A packet's epoch must show busy from shortly after it is taken until its verdict is out
  always @(posedge clk) begin
    if (rst_n) begin
      automatic int unsigned taken_epoch = 0;
      automatic int unsigned done_epoch = 0;
      automatic bit taken = job_valid && job_ready;
      automatic bit done = verdict_valid && !verdict_presented;
      automatic verdict_t taken_verdict = verdict_t'(verdicts[jobs_taken]);
      automatic verdict_t done_verdict = verdict_t'(verdicts[verdicts_seen]);
      if (taken) taken_epoch = 32'(taken_verdict.epoch);
      if (done) done_epoch = 32'(done_verdict.epoch);
      for (int epoch = 0; epoch < EPOCHS; epoch++) begin
        automatic int unsigned waiting = in_flight[epoch] - (done && done_epoch == epoch ? 1 : 0);
        if (waiting > 0 && cycle - busy_since[epoch] >= BUSY_SETTLE_CYCLES && !epoch_busy[epoch]) begin
          $display("ERROR: epoch %0d not busy with %0d packets in the slice", epoch,
                   in_flight[epoch]);
          errors++;
        end
        if (taken && taken_epoch == epoch && !(done && done_epoch == epoch)) begin
          if (in_flight[epoch] == 0) busy_since[epoch] <= cycle;
          in_flight[epoch] <= in_flight[epoch] + 1;
        end else if (done && done_epoch == epoch && !(taken && taken_epoch == epoch)) begin
          in_flight[epoch] <= in_flight[epoch] - 1;
        end
      end
    end
  end

  // Scan rate. A start slot is a cycle with no packet in scan or with the last
  // window of one, and every slot up to the last packet should start a scan
  // unless all in-flight places are taken. The first packets of a run wait
  // for their cells from an idle buffer, so slots before the eighth start are
  // counted apart. A packet that continues the flow of the packet scanned
  // just before it may lose the slot of that packet's last window, because
  // the lanes hand their end states over through a register, so that slot is
  // also counted apart. With +rate any other missed slot is an error.
  localparam int unsigned WARM_STARTS = 8;
  bit rate_check;
  int unsigned scan_starts;
  int unsigned scan_first_cycle;
  int unsigned scan_end_cycle;
  int unsigned slots_held;
  int unsigned slots_missed;
  int unsigned slots_warm;
  int unsigned slots_handover;
  int unsigned inflight_peak;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit slot = !dut.u_scan_engine.u_feeder.scan_active_q ||
          dut.u_scan_engine.u_feeder.scan_last;
      if (dut.u_scan_engine.scan_start) begin
        if (scan_starts == 0) scan_first_cycle <= cycle;
        scan_starts <= scan_starts + 1;
      end else if (slot && scan_starts != 0 && scan_starts < job_count) begin
        automatic scan_job_t next_job = scan_job_t'(jobs[scan_starts][JOB_W-1:0]);
        automatic scan_job_t last_job = scan_job_t'(jobs[scan_starts-1][JOB_W-1:0]);
        automatic bit handover = dut.u_scan_engine.u_feeder.scan_last && last_job.carry_out_en &&
            next_job.continue_flow && dut.u_scan_engine.u_feeder.start_ready;
        if (!dut.u_scan_engine.scan_start_allow) slots_held <= slots_held + 1;
        else if (handover) slots_handover <= slots_handover + 1;
        else if (scan_starts < WARM_STARTS) slots_warm <= slots_warm + 1;
        else begin
          if (slots_missed < 8)
            $display("missed start slot at cycle %0d before packet %0d (descriptor %0d, %0d cells queued)",
                     cycle, scan_starts, dut.u_scan_engine.u_feeder.desc_valid,
                     dut.u_scan_engine.u_feeder.slot_count_q);
          slots_missed <= slots_missed + 1;
        end
      end
      if (dut.u_scan_engine.u_feeder.scan_active_q) scan_end_cycle <= cycle;
      if (32'(dut.u_scan_engine.inflight_q) > inflight_peak) inflight_peak <= 32'(dut.u_scan_engine.inflight_q);
    end
  end

  function automatic int unsigned scan_cycles_of(input int unsigned index);
    int unsigned bytes;
    bytes = stream_bytes(index);
    return (bytes <= LANES) ? 1 : (bytes + LANES - 1) / LANES;
  endfunction

  // Stimulus
  task automatic load_image(input int unsigned which, input logic epoch);
    int unsigned count;
    count = meta[META_WRITES0+which];
    while (epoch_busy[epoch]) @(negedge clk);
    for (int detector = 0; detector < HASHED_DETECTORS; detector++) begin
      for (int level = 0; level < MAX_LEVELS; level++) begin
        seeds[epoch][detector][level] = which == 0 ? seed_words0[detector*MAX_LEVELS+level] :
            seed_words1[detector*MAX_LEVELS+level];
      end
    end
    for (int index = 0; index < PORT_RANGES; index++) begin
      port_ranges[epoch][index] = port_range_t'(which == 0 ? port_words0[index] : port_words1[index]);
    end
    for (int unsigned index = 0; index < count; index++) begin
      logic [WRITE_W-1:0] word;
      @(negedge clk);
      if (epoch_busy[epoch]) begin
        $display("ERROR: epoch %0d in use while its tables load", epoch);
        errors++;
      end
      word = which == 0 ? image0_writes[index] : image1_writes[index];
      table_write.valid = 1'b1;
      table_write.epoch = epoch;
      table_write.data = word[TABLE_WORD_W-1:0];
      table_write.word = word[TABLE_WORD_W+:TABLE_WORD_ADDR_W];
      table_write.section = word[TABLE_WORD_W+TABLE_WORD_ADDR_W+:4];
      table_write.table_id = table_id_e'(word[TABLE_WORD_W+TABLE_WORD_ADDR_W+4+:4]);
    end
    @(negedge clk);
    table_write = '0;
  endtask

  task automatic offer_jobs();
    for (int unsigned index = 0; index < job_count; index++) begin
      logic [CONTROL_W-1:0] control;
      int unsigned gap;
      control = jobs[index][JOB_W+:CONTROL_W];
      gap = 32'(control[31:16]);
      if (control[CTRL_LOAD]) begin
        load_running = 1'b1;
        fork
          begin
            load_image(1, !active_epoch);
            load_running = 1'b0;
          end
        join_none
      end
      if (control[CTRL_DRAIN]) begin
        while (load_running || verdicts_seen != index) @(negedge clk);
      end
      while (cycle < taken_cycle + gap) @(negedge clk);
      if (control[CTRL_SWITCH]) begin
        // The previous packet must still be in scan when the epoch flips
        if (scans_done >= index || !epoch_busy[active_epoch]) begin
          $display("ERROR: epoch switch came after the running packet finished");
          errors++;
        end
        epoch_image_gen[!active_epoch] = meta[META_GEN1][IMAGE_GEN_W-1:0];
        active_epoch = !active_epoch;
        switch_count++;
      end
      job = scan_job_t'(jobs[index][JOB_W-1:0]);
      job_valid = 1'b1;
      do @(posedge clk); while (!job_ready);
      @(negedge clk);
      job_valid = 1'b0;
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case=<folder>");
    rate_check = $test$plusargs("rate");
    read_case_file("meta.hex");
    $readmemh({case_dir, "/meta.hex"}, meta);
    if (meta[META_JOB_W] != JOB_W || meta[META_VERDICT_W] != VERDICT_W ||
        (meta[META_CARRIES] != 0 && meta[META_CARRY_W] != CARRY_W))
      $fatal(
          1,
          "generator widths %0d/%0d/%0d, package %0d/%0d/%0d (build with MGD_CFG_PNR)",
          meta[META_JOB_W],
          meta[META_VERDICT_W],
          meta[META_CARRY_W],
          JOB_W,
          VERDICT_W,
          CARRY_W
      );
    foreach (cells[index]) cells[index] = '0;
    read_case_file("image0.hex");
    read_case_file("image1.hex");
    read_case_file("cells.hex");
    read_case_file("jobs.hex");
    read_case_file("verdicts.hex");
    read_case_file("streams.hex");
    $readmemh({case_dir, "/image0.hex"}, image0_writes);
    $readmemh({case_dir, "/image1.hex"}, image1_writes);
    $readmemh({case_dir, "/seeds0.hex"}, seed_words0);
    $readmemh({case_dir, "/seeds1.hex"}, seed_words1);
    $readmemh({case_dir, "/ports0.hex"}, port_words0);
    $readmemh({case_dir, "/ports1.hex"}, port_words1);
    $readmemh({case_dir, "/cells.hex"}, cells);
    $readmemh({case_dir, "/jobs.hex"}, jobs);
    $readmemh({case_dir, "/verdicts.hex"}, verdicts);
    $readmemh({case_dir, "/verdict_masks.hex"}, verdict_masks);
    $readmemh({case_dir, "/streams.hex"}, stream_lengths);
    job_count   = meta[META_JOBS];
    carry_count = meta[META_CARRIES];
    if (carry_count != 0) begin
      $readmemh({case_dir, "/carries.hex"}, carries);
      $readmemh({case_dir, "/carry_masks.hex"}, carry_masks);
    end

    cycle = 0;
    jobs_taken = 0;
    verdicts_seen = 0;
    carries_seen = 0;
    mismatch_pulses = 0;
    scans_done = 0;
    unrecorded_total = 0;
    overhead_first = 0;
    verdict_presented = 1'b0;
    errors = 0;
    scan_starts = 0;
    scan_first_cycle = 0;
    scan_end_cycle = 0;
    slots_held = 0;
    slots_missed = 0;
    slots_warm = 0;
    slots_handover = 0;
    inflight_peak = 0;
    taken_cycle = 0;
    load_running = 1'b0;
    switch_count = 0;
    foreach (in_flight[epoch]) begin
      in_flight[epoch]  = 0;
      busy_since[epoch] = 0;
    end
    job_valid = 1'b0;
    job = '0;
    table_write = '0;
    active_epoch = 1'b0;
    epoch_image_gen[0] = meta[META_GEN0][IMAGE_GEN_W-1:0];
    epoch_image_gen[1] = meta[META_GEN0][IMAGE_GEN_W-1:0] - 1'b1;
    foreach (seeds[epoch, detector, level]) seeds[epoch][detector][level] = '0;
    foreach (port_ranges[epoch, index]) port_ranges[epoch][index] = '0;

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    load_image(0, 1'b0);
    repeat (4) @(negedge clk);
    offer_jobs();

    while (verdicts_seen < job_count || carries_seen < carry_count) @(negedge clk);
    repeat (DRAIN_CYCLES) @(negedge clk);

    if (scans_done != job_count) begin
      $display("ERROR: %0d scan-done pulses for %0d jobs", scans_done, job_count);
      errors++;
    end
    if (credits != int'(JOB_QUEUE_DEPTH)) begin
      $display("ERROR: %0d job queue credits after the last verdict, %0d places", credits,
               JOB_QUEUE_DEPTH);
      errors++;
    end
    if (mismatch_pulses != meta[META_MISMATCHES]) begin
      $display("ERROR: %0d carry mismatch pulses, the model has %0d", mismatch_pulses,
               meta[META_MISMATCHES]);
      errors++;
    end
    if (unrecorded_total != longint'(meta[META_UNRECORDED])) begin
      $display("ERROR: %0d unrecorded events counted, the model has %0d", unrecorded_total,
               meta[META_UNRECORDED]);
      errors++;
    end
    begin
      longint unsigned scan_cycles;
      int unsigned span;
      scan_cycles = 0;
      for (int unsigned index = 0; index < job_count; index++) begin
        scan_cycles += longint'(scan_cycles_of(index));
      end
      span = scan_end_cycle - scan_first_cycle;
      $display("rate %.3f packets a cycle over %0d cycles, %.2f scan cycles a packet",
               real'(job_count) / real'(span), span, real'(scan_cycles) / real'(job_count));
      $display("start slots: %0d held by the in-flight limit, %0d by the chain handover, %0d missed in the first %0d starts, %0d missed later, peak %0d in flight",
               slots_held, slots_handover, slots_warm, WARM_STARTS, slots_missed, inflight_peak);
      if (rate_check && slots_missed != 0) begin
        $display("ERROR: %0d start slots missed with room in flight", slots_missed);
        errors++;
      end
      if (rate_check && longint'(span) != scan_cycles + longint'(slots_held) +
          longint'(slots_handover) + longint'(slots_warm)) begin
        $display("ERROR: %0d cycles for %0d scan cycles and %0d held, %0d handover and %0d early slots",
                 span, scan_cycles, slots_held, slots_handover, slots_warm);
        errors++;
      end
      if (rate_check && meta[META_HANDOVERS] != '1 && slots_handover != meta[META_HANDOVERS]) begin
        $display("ERROR: %0d start slots lost to the chain handover, the model has %0d",
                 slots_handover, meta[META_HANDOVERS]);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d jobs, %0d carries, %0d epoch switches, scan overhead %0d cycles, %0d cycles",
             job_count, carry_count, switch_count, overhead_first, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
