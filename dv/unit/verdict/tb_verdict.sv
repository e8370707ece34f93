// Verdict unit test: random packets and event vectors against a sequential model
module tb_verdict;

  import mgd_pkg::*;

  localparam int unsigned LATENCY = 9;
  localparam int unsigned PACKETS = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned SIG_POOL = 64;

  logic clk;
  logic rst_n;
  logic scan_valid;
  logic scan_first;
  logic scan_last;
  scan_packet_t scan_packet;
  lane_event_t [EVENTS_PER_CYCLE-1:0] scan_events;
  port_range_t port_ranges[EPOCHS][PORT_RANGES];
  logic verdict_valid;
  verdict_t verdict;
  logic verdict_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] verdict_unrecorded;

  mgd_verdict_unit u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .scan_valid              (scan_valid),
      .scan_first              (scan_first),
      .scan_last               (scan_last),
      .scan_packet             (scan_packet),
      .scan_events             (scan_events),
      .port_ranges             (port_ranges),
      .verdict_valid           (verdict_valid),
      .verdict                 (verdict),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded      (verdict_unrecorded)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Rules are drawn per signature from a small pool, so ties are common
  rule_t rule_pool[SIG_POOL];

  // Model state of the packet being scanned
  typedef struct {
    verdict_t verdict;
    logic [EVENT_COUNT_W-1:0] unrecorded;
    longint due;
  } expect_t;

  expect_t expected[$];
  longint cycle;
  logic model_open;
  scan_packet_t model_packet;
  logic [PORT_GROUPS-1:0] model_mask;
  verdict_t model_verdict;
  int verdicts_checked;
  int flood_packets;
  int overflow_packets;
  int errors;
  logic [EVENT_COUNT_W-1:0] largest_occurrences;

  function automatic logic [PORT_GROUPS-1:0] port_mask(scan_packet_t packet);
    logic [PORT_GROUPS-1:0] mask = '0;
    foreach (port_ranges[packet.epoch][r]) begin
      port_range_t range = port_ranges[packet.epoch][r];
      if (range.valid && ((range.lo <= packet.src_port && packet.src_port <= range.hi) ||
                          (range.lo <= packet.dst_port && packet.dst_port <= range.hi))) begin
        mask[range.group] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic bit qualifies(lane_event_t e, scan_packet_t packet,
                                   logic [PORT_GROUPS-1:0] mask);
    bit window;
    bit protocol;
    bit port;
    window = (e.rule.end_min == 0 && e.rule.end_max == 0) ||
        (e.rule.end_min <= e.evt.end_offset && e.evt.end_offset <= e.rule.end_max);
    protocol = (e.rule.protocols & packet.protocols) != 0;
    port = (e.rule.port_groups == 0) || ((e.rule.port_groups & mask) != 0);
    return window && protocol && port;
  endfunction

  // Monitor and model, on the values the unit samples
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      model_open = 1'b0;
      expected.delete();
    end else begin
      if (scan_valid) begin
        if (scan_first) begin
          model_open = 1'b1;
          model_packet = scan_packet;
          model_mask = port_mask(scan_packet);
          model_verdict = '0;
          model_verdict.id = scan_packet.id;
          model_verdict.epoch = scan_packet.epoch;
          model_verdict.image_gen = scan_packet.image_gen;
          model_verdict.carry_mismatch = scan_packet.carry_mismatch;
          model_verdict.action = ACTION_PASS;
        end
        if (!model_open) $fatal(1, "testbench drove a scan cycle outside a packet");
        for (int i = 0; i < EVENTS_PER_CYCLE; i++) begin
          lane_event_t e;
          e = scan_events[i];
          if (!e.valid) continue;
          model_verdict.occurrences++;
          if (!qualifies(e, model_packet, model_mask)) continue;
          model_verdict.qualifying++;
          if (32'(model_verdict.recorded) < RECORD_EVENTS) begin
            model_verdict.events[model_verdict.recorded] = e.evt;
            model_verdict.recorded++;
          end
          if (!model_verdict.matched || e.rule.prio > model_verdict.prio ||
              (e.rule.prio == model_verdict.prio && e.rule.action > model_verdict.action)) begin
            model_verdict.matched = 1'b1;
            model_verdict.prio = e.rule.prio;
            model_verdict.action = e.rule.action;
            model_verdict.deciding_sig = e.evt.sig;
            model_verdict.stat_group = e.rule.stat_group;
          end
        end
        if (scan_last) begin
          expect_t x;
          x.verdict = model_verdict;
          x.unrecorded = model_verdict.qualifying - EVENT_COUNT_W'(model_verdict.recorded);
          x.due = cycle + longint'(LATENCY);
          expected.push_back(x);
          model_open = 1'b0;
          if (32'(model_verdict.qualifying) > RECORD_EVENTS) overflow_packets++;
          if (model_verdict.occurrences > largest_occurrences) begin
            largest_occurrences = model_verdict.occurrences;
          end
        end
      end

      if (verdict_valid) begin
        if (expected.size() == 0) begin
          $error("verdict with no packet outstanding");
          errors++;
        end else begin
          expect_t x;
          x = expected.pop_front();
          verdicts_checked++;
          if (x.due != cycle) begin
            $error("verdict for packet %h at cycle %0d, expected at %0d", x.verdict.id, cycle,
                   x.due);
            errors++;
          end
          if (verdict !== x.verdict) begin
            $error("verdict mismatch for packet %h\n  got      %p\n  expected %p", x.verdict.id,
                   verdict, x.verdict);
            errors++;
          end
          if (verdict_unrecorded_valid !== (x.unrecorded != 0) ||
              (x.unrecorded != 0 && verdict_unrecorded !== x.unrecorded)) begin
            $error("unrecorded count %0d/%0d, expected %0d", verdict_unrecorded_valid,
                   verdict_unrecorded, x.unrecorded);
            errors++;
          end
        end
      end else if (verdict_unrecorded_valid) begin
        $error("unrecorded pulse without a verdict");
        errors++;
      end
    end
  end

  // Stimulus
  function automatic rule_t random_rule();
    rule_t rule;
    rule.end_min = '0;
    rule.end_max = '0;
    if ($urandom_range(1) == 1) begin
      rule.end_min = PKT_LEN_W'($urandom_range(0, 300));
      rule.end_max = rule.end_min + PKT_LEN_W'($urandom_range(0, 400));
    end
    rule.protocols = ($urandom_range(3) == 0) ? 2'($urandom()) : 2'b11;
    rule.port_groups = ($urandom_range(1) == 1) ? '0 :
        PORT_GROUPS'(1 << $urandom_range(PORT_GROUPS - 1)) |
        PORT_GROUPS'(($urandom_range(3) == 0) ? $urandom() : 0);
    rule.prio = ($urandom_range(3) == 0) ? PRIORITY_W'($urandom()) : PRIORITY_W'($urandom_range(3));
    rule.action = action_e'($urandom_range(3));
    rule.stat_group = STAT_GROUP_W'($urandom());
    return rule;
  endfunction

  function automatic lane_event_t random_event(int unsigned density, int unsigned payload_len);
    lane_event_t e;
    int unsigned pick = $urandom_range(SIG_POOL - 1);
    e.valid = ($urandom_range(99) < density);
    e.evt.sig = SIG_ID_W'(pick * 97 + 5);
    e.evt.end_offset = PKT_LEN_W'($urandom_range(1, payload_len));
    e.rule = rule_pool[pick];
    return e;
  endfunction

  task automatic idle_cycle();
    @(posedge clk);
    scan_valid  <= 1'b0;
    scan_first  <= 1'b0;
    scan_last   <= 1'b0;
    scan_events <= {EVENTS_PER_CYCLE{lane_event_t'(0)}};
  endtask

  task automatic send_packet(bit jumbo_flood);
    int unsigned cycles;
    int unsigned density;
    int unsigned payload_len;
    int unsigned mode = $urandom_range(99);
    scan_packet_t packet;
    lane_event_t [EVENTS_PER_CYCLE-1:0] cycle_events;

    // Length in scan cycles
    if (mode < 30) cycles = 1;
    else if (mode < 70) cycles = $urandom_range(2, 10);
    else if (mode < 98) cycles = $urandom_range(11, 200);
    else cycles = $urandom_range(2000, 2305);
    if (jumbo_flood) cycles = (MAX_PKT_BYTES + CARRY_BYTES + LANES - 1) / LANES;
    payload_len = cycles * LANES;

    // Event density in percent
    mode = $urandom_range(99);
    if (mode < 15) density = 0;
    else if (mode < 50) density = 2;
    else if (mode < 80) density = 20;
    else if (mode < 90) density = 60;
    else density = 100;
    if (jumbo_flood) density = 100;
    if (density == 100) flood_packets++;

    packet.id = pkt_id_t'($urandom());
    packet.protocols = ($urandom_range(1) == 1) ? 2'b01 : 2'b10;
    packet.src_port = ($urandom_range(1) == 1) ? 16'($urandom_range(0, 2000)) : 16'($urandom());
    packet.dst_port = ($urandom_range(1) == 1) ? 16'($urandom_range(0, 2000)) : 16'($urandom());
    packet.epoch = 1'($urandom());
    packet.image_gen = IMAGE_GEN_W'($urandom());
    packet.carry_mismatch = 1'($urandom());
    packet.payload_len = PKT_LEN_W'(payload_len);

    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      scan_valid  <= 1'b1;
      scan_first  <= (c == 0);
      scan_last   <= (c == cycles - 1);
      scan_packet <= (c == 0) ? packet : scan_packet_t'($urandom());
      // Whole-vector assignment, because nonblocking writes to single
      // elements in this loop left one valid event a cycle under Verilator
      for (int i = 0; i < EVENTS_PER_CYCLE; i++) begin
        cycle_events[i] = random_event(density, payload_len);
      end
      scan_events <= cycle_events;
    end
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    verdicts_checked = 0;
    flood_packets = 0;
    overflow_packets = 0;
    largest_occurrences = '0;
    model_open = 1'b0;
    rst_n = 1'b0;
    scan_valid = 1'b0;
    scan_first = 1'b0;
    scan_last = 1'b0;
    scan_packet = '0;
    scan_events = {EVENTS_PER_CYCLE{lane_event_t'(0)}};
    foreach (rule_pool[s]) rule_pool[s] = random_rule();
    foreach (port_ranges[e, r]) begin
      port_ranges[e][r].valid = ($urandom_range(3) != 0);
      port_ranges[e][r].group = PORT_GROUP_W'($urandom());
      port_ranges[e][r].lo = 16'($urandom_range(0, 2000));
      port_ranges[e][r].hi = port_ranges[e][r].lo + 16'($urandom_range(0, 100));
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int p = 0; p < PACKETS; p++) begin
      // The largest payload with every slot valid, twice
      send_packet(p == 10 || p == PACKETS - 10);
      if ($urandom_range(99) < 30) begin
        repeat ($urandom_range(1, 3)) idle_cycle();
      end

      // Reset in the middle of traffic, then a packet in the first cycle after it
      if (p == PACKETS / 2) begin
        @(posedge clk);
        scan_valid <= 1'b1;
        scan_first <= 1'b1;
        scan_last  <= 1'b0;
        rst_n      <= 1'b0;
        repeat (3) idle_cycle();
        rst_n <= 1'b1;
      end
    end
    idle_cycle();
    repeat (LATENCY + 2) @(posedge clk);

    if (expected.size() != 0) begin
      $error("%0d verdicts missing", expected.size());
      errors++;
    end
    $display("%0d verdicts checked, %0d flood packets, %0d packets past the record",
             verdicts_checked, flood_packets, overflow_packets);
    $display("largest packet: %0d events", largest_occurrences);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (verdicts_checked < PACKETS / 2 || overflow_packets == 0 || flood_packets == 0 ||
        32'(largest_occurrences) < 65536)
      $fatal(1, "stimulus did not reach its cases");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
