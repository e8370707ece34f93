// Unit testbench of mgd_dispatcher with modelled engine slices
module tb_dispatcher;

  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned SLICE_QUEUE = 2;

  logic clk;
  logic rst_n;
  logic desc_valid;
  logic desc_ready;
  pkt_desc_t desc;
  logic scan_enable;
  logic fail_closed;
  logic [CLASSES-1:0] class_drop;
  logic [CELL_W:0] overload_threshold;
  logic [CELL_W:0] buffer_cells_used;
  logic image_valid;
  logic [SLICES-1:0] job_valid;
  logic [SLICES-1:0] job_ready;
  scan_job_t job;
  logic [SLICES-1:0] slice_done;
  logic link_valid;
  logic link_ready;
  release_link_t link;
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;
  logic count_class_valid;
  pkt_class_e count_class;
  logic count_mac_error_valid;
  logic [PORT_W-1:0] count_mac_error_port;
  logic count_overload_forward;
  logic count_overload_drop;
  logic count_no_table_forward;
  logic count_no_table_drop;
  logic count_class_drop;

  typedef struct packed {
    logic class_valid;
    pkt_class_e pkt_class;
    logic mac_error_valid;
    logic [PORT_W-1:0] mac_error_port;
    logic overload_forward;
    logic overload_drop;
    logic no_table_forward;
    logic no_table_drop;
    logic class_drop;
  } counts_t;

  // Scoreboard
  release_link_t link_expected[$];
  release_verdict_t direct_expected[$];
  scan_job_t job_expected[$];
  logic [CELL_W-1:0] free_heads[$];
  bit link_seen[CELLS];
  int unsigned link_cycle[CELLS];
  counts_t counts_expected;
  int unsigned outstanding[SLICES];
  int unsigned slice_queued[SLICES];
  bit slice_scanning[SLICES];
  int unsigned slice_left[SLICES];
  int unsigned fate_count[3];
  int unsigned reason_count[8];
  int unsigned class_count[CLASSES];
  int unsigned slice_jobs[SLICES];
  int unsigned sent;
  int unsigned links;
  int unsigned directs;
  int unsigned jobs;
  int unsigned cycles;
  int unsigned errors;
  int unsigned max_list;
  bit desc_taken;

  // Knobs
  bit driving;
  int unsigned send_limit;
  int unsigned desc_percent;
  int unsigned link_percent;
  int unsigned direct_percent;
  int unsigned slice_percent;
  int unsigned policy_percent;
  int unsigned scan_percent;
  int unsigned scan_cycles;

  mgd_dispatcher dut (
      .clk(clk),
      .rst_n(rst_n),
      .desc_valid(desc_valid),
      .desc_ready(desc_ready),
      .desc(desc),
      .scan_enable(scan_enable),
      .fail_closed(fail_closed),
      .class_drop(class_drop),
      .overload_threshold(overload_threshold),
      .buffer_cells_used(buffer_cells_used),
      .image_valid(image_valid),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .slice_done(slice_done),
      .link_valid(link_valid),
      .link_ready(link_ready),
      .link(link),
      .direct_valid(direct_valid),
      .direct_ready(direct_ready),
      .direct(direct),
      .count_class_valid(count_class_valid),
      .count_class(count_class),
      .count_mac_error_valid(count_mac_error_valid),
      .count_mac_error_port(count_mac_error_port),
      .count_overload_forward(count_overload_forward),
      .count_overload_drop(count_overload_drop),
      .count_no_table_forward(count_no_table_forward),
      .count_no_table_drop(count_no_table_drop),
      .count_class_drop(count_class_drop)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  // Decision written from the dispatch rules
  task automatic decide(input pkt_desc_t d, output bit scan, output release_verdict_t verdict,
                        output counts_t counts);
    bit l4;
    bit drop;
    drop_reason_e reason;
    l4 = (d.pkt_class == CLASS_TCP) || (d.pkt_class == CLASS_UDP);
    scan = 1'b0;
    drop = 1'b0;
    reason = DROP_NONE;
    counts = '0;
    counts.class_valid = 1'b1;
    counts.pkt_class = d.pkt_class;
    if (d.pkt_class == CLASS_MAC_ERROR) begin
      drop = 1'b1;
      reason = DROP_MAC_ERROR;
      counts.mac_error_valid = 1'b1;
      counts.mac_error_port = d.port;
    end else if (!l4) begin
      drop = class_drop[d.pkt_class];
      reason = drop ? DROP_CLASS : DROP_NONE;
      counts.class_drop = drop;
    end else if (!image_valid || !scan_enable) begin
      drop = fail_closed;
      reason = drop ? DROP_NO_TABLE : DROP_NONE;
      counts.no_table_drop = drop;
      counts.no_table_forward = !drop;
    end else if (buffer_cells_used > overload_threshold) begin
      drop = fail_closed;
      reason = drop ? DROP_OVERLOAD : DROP_NONE;
      counts.overload_drop = drop;
      counts.overload_forward = !drop;
    end else begin
      scan = 1'b1;
    end
    verdict = '0;
    verdict.id = d.id;
    verdict.drop = drop;
    verdict.reason = reason;
    verdict.status = STATUS_UNSCANNED;
    verdict.action = drop ? ACTION_DROP : ACTION_PASS;
  endtask

  function automatic scan_job_t job_of(input pkt_desc_t d);
    scan_job_t j;
    j = '0;
    j.id = d.id;
    j.payload_offset = d.payload_offset;
    j.payload_len = d.payload_len;
    j.protocols[PROTO_TCP_BIT] = d.pkt_class == CLASS_TCP;
    j.protocols[PROTO_UDP_BIT] = d.pkt_class == CLASS_UDP;
    j.src_port = d.tuple.src_port;
    j.dst_port = d.tuple.dst_port;
    j.tcp_seq = d.tcp_seq;
    return j;
  endfunction

  function automatic pkt_desc_t random_desc(input logic [CELL_W-1:0] head);
    pkt_desc_t   d;
    int unsigned pick;
    d = '0;
    d.id.head = head;
    d.id.gen = PKT_GEN_W'($urandom);
    d.port = PORT_W'($urandom);
    pick = $urandom % 100;
    if (pick < scan_percent) begin
      d.pkt_class = ($urandom % 3 == 0) ? CLASS_UDP : CLASS_TCP;
    end else begin
      d.pkt_class = pkt_class_e'(2 + $urandom % 7);
    end
    d.pkt_len = PKT_LEN_W'(MIN_PKT_BYTES + $urandom % (MAX_PKT_BYTES - MIN_PKT_BYTES + 1));
    if ((d.pkt_class == CLASS_TCP) || (d.pkt_class == CLASS_UDP)) begin
      d.payload_offset = PKT_LEN_W'(42 + 4 * ($urandom % 40));
      d.payload_len = PKT_LEN_W'($urandom % 1500);
      d.tuple.src_ip = {$urandom, $urandom, $urandom, $urandom};
      d.tuple.dst_ip = {$urandom, $urandom, $urandom, $urandom};
      d.tuple.src_port = 16'($urandom);
      d.tuple.dst_port = 16'($urandom);
      d.tuple.protocol = (d.pkt_class == CLASS_TCP) ? 8'd6 : 8'd17;
      d.tuple.ipv6 = 1'($urandom);
    end
    if (d.pkt_class == CLASS_TCP) begin
      d.tcp_seq   = $urandom;
      d.tcp_flags = 8'($urandom);
    end
    d.timestamp = {$urandom, $urandom};
    return d;
  endfunction

  // Descriptor source, holding each descriptor until it is taken
  always @(negedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
    end else if (!desc_valid || desc_taken) begin
      if (driving && sent < send_limit && free_heads.size() != 0 &&
          ($urandom % 100) < desc_percent) begin
        desc <= random_desc(free_heads.pop_front());
        desc_valid <= 1'b1;
        sent <= sent + 1;
      end else begin
        desc_valid <= 1'b0;
      end
    end
  end

  // Policy inputs and output backpressure
  always @(negedge clk) begin
    link_ready   <= ($urandom % 100) < link_percent;
    direct_ready <= ($urandom % 100) < direct_percent;
    if (($urandom % 100) < policy_percent) begin
      scan_enable <= ($urandom % 8) != 0;
      image_valid <= ($urandom % 8) != 0;
      fail_closed <= 1'($urandom);
      class_drop <= CLASSES'($urandom);
      overload_threshold <= (CELL_W + 1)'(4000 + $urandom % 200);
    end
    buffer_cells_used <= (CELL_W + 1)'(3950 + $urandom % 200 + (($urandom % 4 == 0) ? 3000 : 0));
  end

  // Engine slices: a two-deep input queue and one packet in scan
  always @(negedge clk) begin
    for (int k = 0; k < SLICES; k++) begin
      job_ready[k] <= rst_n && (slice_queued[k] < SLICE_QUEUE) && (($urandom % 100) < slice_percent);
      slice_done[k] <= rst_n && slice_scanning[k] && (slice_left[k] == 0);
    end
  end

  // Scoreboard
  always @(posedge clk) begin
    bit scan;
    release_verdict_t verdict;
    counts_t counts;
    counts_t counts_seen;
    int unsigned chosen;
    int unsigned taken;

    if (!rst_n) begin
      desc_taken <= 1'b0;
      if (desc_ready || link_valid || direct_valid || (job_valid != '0)) begin
        $error("handshake signal high in reset");
        errors++;
      end
    end else begin
      // Counter pulses follow the take by one cycle
      counts_seen = '0;
      counts_seen.class_valid = count_class_valid;
      counts_seen.pkt_class = count_class_valid ? count_class : CLASS_TCP;
      counts_seen.mac_error_valid = count_mac_error_valid;
      counts_seen.mac_error_port = count_mac_error_valid ? count_mac_error_port : '0;
      counts_seen.overload_forward = count_overload_forward;
      counts_seen.overload_drop = count_overload_drop;
      counts_seen.no_table_forward = count_no_table_forward;
      counts_seen.no_table_drop = count_no_table_drop;
      counts_seen.class_drop = count_class_drop;
      if (counts_seen !== counts_expected) begin
        $error("counter pulses %p, expected %p", counts_seen, counts_expected);
        errors++;
      end
      counts_expected = '0;
      counts_expected.pkt_class = CLASS_TCP;

      // Descriptor taken: decide with the policy of this cycle
      desc_taken <= desc_valid && desc_ready;
      if (desc_valid && desc_ready) begin
        decide(desc, scan, verdict, counts);
        counts_expected = counts;
        if (!counts.mac_error_valid) begin
          counts_expected.mac_error_port = '0;
        end
        link_expected.push_back('{id: desc.id, pred: '0, pred_valid: 1'b0,
                                pkt_len: desc.pkt_len, port: desc.port});
        if (scan) begin
          job_expected.push_back(job_of(desc));
          fate_count[0]++;
        end else begin
          direct_expected.push_back(verdict);
          fate_count[verdict.drop?2 : 1]++;
          reason_count[verdict.reason]++;
        end
        class_count[desc.pkt_class]++;
      end

      // Links, in arrival order
      if (link_valid && link_ready) begin
        if (link_expected.size() == 0 || link !== link_expected[0]) begin
          $error("link %p, expected %p", link, (link_expected.size() != 0) ? link_expected[0] : '0);
          errors++;
        end else begin
          void'(link_expected.pop_front());
        end
        link_seen[link.id.head]  = 1'b1;
        link_cycle[link.id.head] = cycles;
        links++;
      end

      // Direct verdicts, after their links
      if (direct_valid && direct_ready) begin
        if (direct_expected.size() == 0 || direct !== direct_expected[0]) begin
          $error("direct verdict %p, expected %p", direct,
                 (direct_expected.size() != 0) ? direct_expected[0] : '0);
          errors++;
        end else begin
          void'(direct_expected.pop_front());
        end
        if (!link_seen[direct.id.head] || link_cycle[direct.id.head] >= cycles) begin
          $error("direct verdict for head %0d before its link", direct.id.head);
          errors++;
        end
        link_seen[direct.id.head] = 1'b0;
        free_heads.push_back(direct.id.head);
        directs++;
      end

      // Jobs: oldest first, after their links, to the least-loaded free slice
      taken  = 0;
      chosen = 0;
      for (int k = 0; k < SLICES; k++) begin
        if (job_valid[k] && job_ready[k]) begin
          taken++;
          chosen = k;
        end
      end
      if ((job_valid & ~job_ready) != '0) begin
        $error("job offered to a slice without room");
        errors++;
      end
      if (taken > 1) begin
        $error("job taken by %0d slices", taken);
        errors++;
      end
      if (taken == 1) begin
        if (job_expected.size() == 0 || job !== job_expected[0]) begin
          $error("job %p, expected %p", job, (job_expected.size() != 0) ? job_expected[0] : '0);
          errors++;
        end else begin
          void'(job_expected.pop_front());
        end
        if (!link_seen[job.id.head] || link_cycle[job.id.head] >= cycles) begin
          $error("job for head %0d before its link", job.id.head);
          errors++;
        end
        for (int j = 0; j < SLICES; j++) begin
          if (job_ready[j] && ((outstanding[j] < outstanding[chosen]) ||
                               ((outstanding[j] == outstanding[chosen]) && (j < chosen)))) begin
            $error("job to slice %0d (load %0d) while slice %0d (load %0d) was free", chosen,
                   outstanding[chosen], j, outstanding[j]);
            errors++;
          end
        end
        link_seen[job.id.head] = 1'b0;
        free_heads.push_back(job.id.head);
        slice_jobs[chosen]++;
        jobs++;
      end

      // Slice model
      for (int k = 0; k < SLICES; k++) begin
        if (slice_done[k]) begin
          slice_scanning[k] = 1'b0;
          outstanding[k]--;
        end
        if (slice_scanning[k] && slice_left[k] != 0) begin
          slice_left[k]--;
        end
        if (taken == 1 && chosen == k) begin
          slice_queued[k]++;
          outstanding[k]++;
        end
        if (!slice_scanning[k] && slice_queued[k] != 0) begin
          slice_queued[k]--;
          slice_scanning[k] = 1'b1;
          slice_left[k] = $urandom % scan_cycles;
        end
      end

      if (32'(dut.u_ready_list.list_count_q) > max_list) begin
        max_list = 32'(dut.u_ready_list.list_count_q);
      end
    end
  end

  // Model state after a reset: every packet in the block is lost
  task automatic clear_model();
    link_expected.delete();
    direct_expected.delete();
    job_expected.delete();
    free_heads.delete();
    for (int unsigned c = 0; c < CELLS; c++) begin
      free_heads.push_back(CELL_W'(c));
      link_seen[c] = 1'b0;
    end
    free_heads.shuffle();
    for (int k = 0; k < SLICES; k++) begin
      outstanding[k] = 0;
      slice_queued[k] = 0;
      slice_scanning[k] = 1'b0;
      slice_left[k] = 0;
    end
    counts_expected = '0;
    counts_expected.pkt_class = CLASS_TCP;
  endtask

  task automatic drain(input string phase);
    int unsigned limit;
    limit = 0;
    while (sent < send_limit || desc_valid || link_expected.size() != 0 ||
           direct_expected.size() != 0 || job_expected.size() != 0) begin
      @(posedge clk);
      limit++;
      if (limit > 200_000) begin
        $fatal(1, "%s: stuck with %0d links, %0d verdicts, %0d jobs outstanding", phase,
               link_expected.size(), direct_expected.size(), job_expected.size());
      end
    end
    $display("%s: %0d packets, %0d links, %0d direct verdicts, %0d jobs, list peak %0d", phase,
             sent, links, directs, jobs, max_list);
  endtask

  task automatic run_phase(input string phase, input int unsigned packets);
    send_limit = sent + packets;
    driving = 1'b1;
    drain(phase);
    driving = 1'b0;
  endtask

  initial begin
    int unsigned phase_cycles;
    int unsigned phase_jobs;
    real job_rate;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycles = 0;
    driving = 1'b0;
    sent = 0;
    desc = '0;
    scan_enable = 1'b1;
    image_valid = 1'b1;
    fail_closed = 1'b0;
    class_drop = 9'h0E0;
    overload_threshold = (CELL_W + 1)'(7168);
    buffer_cells_used = '0;
    desc_percent = 100;
    link_percent = 100;
    direct_percent = 100;
    slice_percent = 100;
    policy_percent = 0;
    scan_percent = 70;
    scan_cycles = 24;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Random policy and backpressure everywhere
    policy_percent = 5;
    for (int round = 0; round < 6; round++) begin
      desc_percent   = 30 + $urandom % 71;
      link_percent   = 20 + $urandom % 81;
      direct_percent = 20 + $urandom % 81;
      slice_percent  = 10 + $urandom % 91;
      run_phase($sformatf("random round %0d", round), 3000);
    end

    // Scanned packets only, every slice free, full input rate
    policy_percent = 0;
    scan_enable = 1'b1;
    image_valid = 1'b1;
    overload_threshold = '1;
    scan_percent = 100;
    desc_percent = 100;
    link_percent = 100;
    slice_percent = 100;
    scan_cycles = 1;
    phase_cycles = cycles;
    phase_jobs = jobs;
    run_phase("scan at full rate", 4000);
    job_rate = real'(jobs - phase_jobs) / real'(cycles - phase_cycles);
    $display("jobs at full rate: %0.3f per cycle", job_rate);
    if (job_rate < 0.49) begin
      $fatal(1, "fewer than one job every two cycles with every slice free");
    end

    // Fill the ready list to the buffer's packet count, then drain it
    scan_cycles = 24;
    slice_percent = 0;
    send_limit = sent + CELLS;
    driving = 1'b1;
    wait (sent == send_limit && link_expected.size() == 0);
    repeat (20) @(posedge clk);
    if (32'(dut.u_ready_list.list_count_q) + 32'(dut.u_ready_list.staging_count) != CELLS) begin
      $fatal(1, "ready list holds only %0d packets", dut.u_ready_list.list_count_q);
    end
    slice_percent = 60;
    drain("ready list filled to capacity");
    driving = 1'b0;

    // Reset in mid-traffic, then traffic again from the first cycle after it
    scan_percent = 70;
    policy_percent = 5;
    for (int round = 0; round < 3; round++) begin
      desc_percent = 80;
      link_percent = 70;
      direct_percent = 70;
      slice_percent = 50;
      send_limit = sent + 100_000;
      driving = 1'b1;
      repeat (200 + $urandom % 500) @(negedge clk);
      rst_n = 1'b0;
      repeat (1 + $urandom % 4) @(negedge clk);
      clear_model();
      send_limit = sent;
      rst_n = 1'b1;
      run_phase($sformatf("after reset %0d", round), 2000);
    end

    foreach (class_count[k]) begin
      if (class_count[k] == 0) begin
        $fatal(1, "class %0d never sent", k);
      end
    end
    for (int r = 32'(DROP_CLASS); r <= 32'(DROP_NO_TABLE); r++) begin
      if (r != 32'(DROP_FLOW_FLAG) && reason_count[r] == 0) begin
        $fatal(1, "drop reason %0d never seen", r);
      end
    end
    $display("fates: %0d scanned, %0d forwarded, %0d dropped", fate_count[0], fate_count[1],
             fate_count[2]);
    foreach (slice_jobs[k]) begin
      $display("slice %0d: %0d jobs", k, slice_jobs[k]);
      if (slice_jobs[k] == 0) begin
        $fatal(1, "slice %0d never got a job", k);
      end
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d cycles", cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
