// Alert DMA test against a host memory that answers writes late
module tb_alert;
  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam longint unsigned BASE_FIRST = 64'h0000_0001_2345_6FC0;
  localparam longint unsigned BASE_SECOND = 64'h0000_0003_0000_1000;
  localparam int unsigned ENTRY = 64;

  typedef byte unsigned record_t[ALERT_RECORD_BYTES];

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  // Unit ports
  logic [63:0] time_ns;
  logic desc_valid;
  pkt_desc_t desc;
  logic [SLICES-1:0] verdict_valid;
  verdict_t verdict[SLICES];
  logic [HOST_ADDR_W-1:0] ring_base;
  logic [RING_SIZE_W-1:0] ring_size;
  logic [RING_INDEX_W-1:0] ring_consumer;
  logic [RING_INDEX_W-1:0] ring_producer;
  logic [15:0] coalesce_count;
  logic [31:0] coalesce_time;
  logic [HOST_ID_W-1:0] host_awid;
  logic [HOST_ADDR_W-1:0] host_awaddr;
  logic [7:0] host_awlen;
  logic [2:0] host_awsize;
  logic [1:0] host_awburst;
  logic host_awvalid;
  logic host_awready;
  logic [HOST_DATA_W-1:0] host_wdata;
  logic [HOST_DATA_W/8-1:0] host_wstrb;
  logic host_wlast;
  logic host_wvalid;
  logic host_wready;
  logic [HOST_ID_W-1:0] host_bid;
  logic [1:0] host_bresp;
  logic host_bvalid;
  logic host_bready;
  logic count_written;
  logic count_ring_drop;
  logic count_queue_drop;
  logic count_write_error;
  logic irq_written;
  logic irq_dropped;

  mgd_alert_dma u_dut (.*);

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Packets as the parser and the verdict unit describe them
  typedef struct {
    logic [CELL_W-1:0] head;
    logic [PKT_GEN_W-1:0] gen;
    logic [PORT_W-1:0] port;
    logic [127:0] src_ip;
    logic [127:0] dst_ip;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [7:0] protocol;
    logic ipv6;
    logic [31:0] tcp_seq;
    logic [63:0] timestamp;
    action_e action;
    int recorded;
    logic [EVENT_COUNT_W-1:0] occurrences;
    logic [EVENT_COUNT_W-1:0] qualifying;
    logic [SIG_ID_W-1:0] deciding_sig;
    logic [IMAGE_GEN_W-1:0] image_gen;
    event_t events[RECORD_EVENTS];
  } packet_t;

  // Record as the interface specification lays it out
  function automatic record_t expected_record(input packet_t packet);
    record_t record;
    foreach (record[index]) record[index] = 8'h00;
    for (int index = 0; index < 16; index++) begin
      record[index] = packet.src_ip[127-8*index-:8];
      record[16+index] = packet.dst_ip[127-8*index-:8];
    end
    record[32] = packet.src_port[7:0];
    record[33] = packet.src_port[15:8];
    record[34] = packet.dst_port[7:0];
    record[35] = packet.dst_port[15:8];
    record[36] = packet.protocol;
    record[37] = 8'(packet.ipv6) | (8'(packet.port) << 1);
    record[38] = 8'(packet.action);
    record[39] = 8'(packet.recorded);
    for (int index = 0; index < 8; index++) record[40+index] = 8'(packet.timestamp >> (8 * index));
    for (int index = 0; index < 4; index++) begin
      record[48+index] = 8'(32'(packet.occurrences) >> (8 * index));
      record[52+index] = 8'(32'(packet.qualifying) >> (8 * index));
      record[60+index] = (packet.protocol == 8'd6) ? 8'(packet.tcp_seq >> (8 * index)) : 8'h00;
    end
    record[56] = 8'(16'(packet.deciding_sig));
    record[57] = 8'(16'(packet.deciding_sig) >> 8);
    record[58] = packet.image_gen[7:0];
    record[59] = packet.image_gen[15:8];
    for (int slot = 0; slot < packet.recorded; slot++) begin
      record[64+4*slot] = 8'(16'(packet.events[slot].sig));
      record[65+4*slot] = 8'(16'(packet.events[slot].sig) >> 8);
      record[66+4*slot] = 8'(16'(packet.events[slot].end_offset));
      record[67+4*slot] = 8'(16'(packet.events[slot].end_offset) >> 8);
    end
    return record;
  endfunction

  longint unsigned stamp_next = 64'd1000;

  function automatic packet_t random_packet(input logic [CELL_W-1:0] head, input int alert_percent);
    packet_t packet;
    packet.head = head;
    packet.gen  = PKT_GEN_W'($urandom());
    packet.port = PORT_W'($urandom());
    packet.ipv6 = 1'($urandom());
    if (packet.ipv6) begin
      packet.src_ip = {$urandom(), $urandom(), $urandom(), $urandom()};
      packet.dst_ip = {$urandom(), $urandom(), $urandom(), $urandom()};
    end else begin
      packet.src_ip = {80'd0, 16'hFFFF, 32'($urandom())};
      packet.dst_ip = {80'd0, 16'hFFFF, 32'($urandom())};
    end
    packet.src_port = 16'($urandom());
    packet.dst_port = 16'($urandom());
    packet.protocol = ($urandom_range(0, 1) == 1) ? 8'd6 : 8'd17;
    packet.tcp_seq  = $urandom();
    stamp_next += 64'($urandom_range(1, 5000));
    packet.timestamp = stamp_next;
    if ($urandom_range(1, 100) <= alert_percent) begin
      packet.action = action_e'($urandom_range(1, 3));
    end else begin
      packet.action = ACTION_PASS;
    end
    packet.recorded = $urandom_range(0, RECORD_EVENTS);
    packet.occurrences = EVENT_COUNT_W'($urandom());
    packet.qualifying = EVENT_COUNT_W'($urandom());
    packet.deciding_sig = SIG_ID_W'($urandom());
    packet.image_gen = IMAGE_GEN_W'($urandom());
    foreach (packet.events[slot]) begin
      packet.events[slot].sig = SIG_ID_W'($urandom());
      packet.events[slot].end_offset = PKT_LEN_W'($urandom());
    end
    return packet;
  endfunction

  // Host memory. Bursts become visible only when their response is taken,
  // so a producer index that moves any earlier finds stale bytes.
  typedef struct {
    longint unsigned address;
    logic [HOST_DATA_W-1:0] beats[$];
    longint due;
    logic [1:0] response;
  } burst_t;

  longint unsigned aw_queue[$];
  logic [HOST_DATA_W-1:0] w_beats[$];
  burst_t assembled[$];
  burst_t responding[$];
  byte unsigned visible[longint unsigned];
  longint last_due = 0;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int delay_min = 0;
  int delay_max = 0;
  int error_percent = 0;
  int error_responses = 0;
  int w_beat_count = 0;

  task automatic reset_host();
    aw_queue.delete();
    w_beats.delete();
    assembled.delete();
    responding.delete();
    w_beat_count = 0;
    last_due = 0;
    host_awready = 1'b0;
    host_wready = 1'b0;
    host_bvalid = 1'b0;
    host_bid = '0;
    host_bresp = 2'b00;
  endtask

  function automatic byte unsigned read_byte(input longint unsigned address);
    return visible.exists(address) ? visible[address] : 8'hA5;
  endfunction

  // Software view of the ring
  longint unsigned base_now = BASE_FIRST;
  int unsigned size_now = 16;
  int unsigned seen = 0;
  bit drain = 1'b1;
  int drain_delay_max = 20;
  longint consumer_due = -1;
  int unsigned consumer_target = 0;
  record_t expected[$];
  int records_checked = 0;
  int records_skipped = 0;
  int written = 0;
  int ring_drops = 0;
  int queue_drops = 0;
  int write_errors = 0;
  int irq_pulses = 0;
  int drop_irq_pulses = 0;
  bit traffic_on = 1'b0;

  // Interrupt coalescing model, lenient by one cycle on each side
  int unsigned unsignalled = 0;
  longint irq_expected_cycle = -1;
  longint unsigned deadline_early = 0;
  longint unsigned deadline_late = 0;
  bit timer_armed = 1'b0;
  longint reached_cycle = -1;
  longint unsigned time_history[longint];
  bit coalesce_check = 1'b0;

  task automatic check_record(input int unsigned entry);
    record_t got;
    bit matched = 1'b0;
    longint unsigned first = base_now + longint'(ENTRY) * longint'(entry);
    int unsigned next_entry = (entry + 1) % size_now;
    longint unsigned second = base_now + longint'(ENTRY) * longint'(next_entry);
    for (int index = 0; index < ENTRY; index++) begin
      got[index] = read_byte(first + longint'(index));
      got[ENTRY+index] = read_byte(second + longint'(index));
    end
    if (expected.size() > 0 && got != expected[0]) begin
      for (int index = 0; index < ALERT_RECORD_BYTES; index++) begin
        if (got[index] != expected[0][index])
          $display(
              "entry %0d byte %0d: got %02h, oldest expected %02h",
              entry,
              index,
              got[index],
              expected[0][index]
          );
      end
    end
    while (expected.size() > 0 && !matched) begin
      record_t want;
      want = expected[0];
      expected.delete(0);
      if (got == want) begin
        matched = 1'b1;
      end else begin
        records_skipped++;
      end
    end
    if (!matched) begin
      string text = "";
      for (int index = 0; index < 16; index++) text = {text, $sformatf("%02h", got[index])};
      fail($sformatf("record at entry %0d matches no expected record (first bytes %s)", entry, text
           ));
    end
    records_checked++;
    // Poison the entries, so a later index that moves early reads stale bytes
    for (int index = 0; index < ENTRY; index++) begin
      visible[first+longint'(index)]  = 8'hEE;
      visible[second+longint'(index)] = 8'hEE;
    end
  endtask

  // Sampling at the rising edge sees the values of the cycle that ends
  bit b_taken = 1'b0;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES))
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    time_history[cycle] = time_ns;
    if (rst_n) begin
      // Counter pulses
      if (count_written) written++;
      if (count_ring_drop) ring_drops++;
      if (count_queue_drop) queue_drops++;
      if (count_write_error) write_errors++;
      if (irq_dropped) drop_irq_pulses++;

      // Producer moves: every record between the last index seen and the new one
      while (size_now != 0 && seen != int'(ring_producer)) begin
        check_record(seen);
        seen = (seen + 2) % size_now;
        if (drain) begin
          consumer_target = seen;
          if (consumer_due < 0) consumer_due = cycle + longint'($urandom_range(1, drain_delay_max));
        end
      end

      // Coalescing model
      if (coalesce_check) begin
        if (irq_written) begin
          irq_pulses++;
          if (coalesce_count != 0 && irq_expected_cycle >= 0) begin
            if (cycle != irq_expected_cycle)
              fail($sformatf("count interrupt at cycle %0d, expected %0d", cycle, irq_expected_cycle
                   ));
            irq_expected_cycle = -1;
          end else if (timer_armed) begin
            if (time_history[cycle-1] < deadline_early)
              fail(
                  $sformatf(
                  "time interrupt at %0d ns, deadline %0d ns", time_history[cycle-1], deadline_early
                  ));
            timer_armed   = 1'b0;
            reached_cycle = -1;
          end else begin
            fail("alert interrupt with nothing to signal");
          end
          unsignalled = 0;
        end else if (irq_expected_cycle >= 0 && cycle > irq_expected_cycle) begin
          fail("count interrupt missing");
          irq_expected_cycle = -1;
        end
        if (timer_armed && reached_cycle < 0 && time_ns >= deadline_late) reached_cycle = cycle;
        if (timer_armed && reached_cycle >= 0 && cycle > reached_cycle + 4) begin
          fail($sformatf(
               "time interrupt missing %0d cycles after its deadline", cycle - reached_cycle));
          timer_armed   = 1'b0;
          reached_cycle = -1;
        end
        if (count_written) begin
          unsignalled++;
          if (coalesce_count != 0 && unsignalled >= coalesce_count) begin
            irq_expected_cycle = cycle + 1;
            timer_armed = 1'b0;
            reached_cycle = -1;
          end else if (unsignalled == 1 && coalesce_time != 0) begin
            timer_armed = 1'b1;
            deadline_early = time_history[cycle-1] + 64'(coalesce_time);
            deadline_late = time_ns + 64'(coalesce_time);
          end
        end
      end

      // Write address and data
      if (host_awvalid && host_awready) begin
        if (host_awid != HOST_ID_ALERT) fail($sformatf("write ID %0d", host_awid));
        if (host_awsize != 3'd4 || host_awburst != 2'b01) fail("burst size or type");
        aw_queue.push_back(longint'(host_awaddr));
        // Entries that software holds, from its consumer index up to the
        // last record it has seen, must not be written
        if (size_now != 0) begin
          automatic longint unsigned offset = longint'(host_awaddr) - base_now;
          automatic int unsigned target = int'(offset / longint'(ENTRY));
          automatic int unsigned held = (seen + size_now - int'(ring_consumer)) % size_now;
          automatic int unsigned place = (target + size_now - int'(ring_consumer)) % size_now;
          if (offset % longint'(ENTRY) != 0 || offset / longint'(ENTRY) >= longint'(size_now)) begin
            fail($sformatf("write to %h, outside the ring", host_awaddr));
          end else if (place < held) begin
            fail($sformatf("write to entry %0d, which software still holds", target));
          end
        end
      end
      if (host_wvalid && host_wready) begin
        if (host_wstrb != '1) fail("partial write strobe");
        w_beats.push_back(host_wdata);
        w_beat_count++;
        if (host_wlast != (w_beat_count == 4)) fail("wlast out of place");
        if (host_wlast) w_beat_count = 0;
      end
      while (aw_queue.size() > 0 && w_beats.size() >= 4) begin
        automatic burst_t burst;
        automatic longint due;
        burst.address = aw_queue.pop_front();
        for (int beat = 0; beat < 4; beat++) burst.beats.push_back(w_beats.pop_front());
        due = cycle + longint'($urandom_range(delay_min, delay_max));
        last_due = (due > last_due) ? due : last_due;
        burst.due = last_due;
        burst.response = ($urandom_range(1, 100) <= error_percent) ? 2'b10 : 2'b00;
        responding.push_back(burst);
      end

      // A response taken at this edge makes its burst visible now, after the
      // producer index was read above
      if (host_bvalid && host_bready) begin
        automatic burst_t burst = responding.pop_front();
        foreach (burst.beats[beat]) begin
          for (int index = 0; index < HOST_DATA_W / 8; index++) begin
            visible[burst.address+longint'(16)*longint'(beat)+longint'(index)] = burst.beats[beat][8*index+:8];
          end
        end
        b_taken = 1'b1;
      end
    end
  end

  // Host and software drive at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      if (b_taken) begin
        host_bvalid = 1'b0;
        b_taken = 1'b0;
      end
      if (!host_bvalid && responding.size() > 0 && responding[0].due <= cycle) begin
        host_bvalid = 1'b1;
        host_bid = HOST_ID_ALERT;
        host_bresp = responding[0].response;
        if (responding[0].response != 2'b00) error_responses++;
      end
      host_awready = ($urandom_range(1, 100) <= aw_ready_percent);
      host_wready  = ($urandom_range(1, 100) <= w_ready_percent);
      if (consumer_due >= 0 && cycle >= consumer_due) begin
        ring_consumer = RING_INDEX_W'(consumer_target);
        consumer_due  = -1;
      end
    end
  end

  // Time advances by a few ns each cycle
  int time_step_max = 3;
  always @(posedge clk) time_ns <= time_ns + 64'($urandom_range(1, time_step_max));

  // Traffic: descriptors, then verdicts some cycles later from any source
  packet_t waiting[$];
  longint waiting_due[$];
  bit head_busy[CELLS];
  longint head_free_at[CELLS];
  int alerts_sent = 0;
  int verdicts_sent = 0;

  function automatic logic [CELL_W-1:0] free_head();
    logic [CELL_W-1:0] head;
    do head = CELL_W'($urandom()); while (head_busy[head] || head_free_at[head] > cycle);
    return head;
  endfunction

  task automatic idle_inputs();
    desc_valid = 1'b0;
    verdict_valid = '0;
    // Sources that are not valid carry noise, which the unit must ignore
    for (int source = 0; source < SLICES; source++) begin
      verdict[source] = verdict_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    end
  endtask

  task automatic send_descriptor(input packet_t packet, input int verdict_delay);
    desc_valid = 1'b1;
    desc = pkt_desc_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    desc.id.head = packet.head;
    desc.id.gen = packet.gen;
    desc.port = packet.port;
    desc.pkt_class = (packet.protocol == 8'd6) ? CLASS_TCP : CLASS_UDP;
    desc.tuple.src_ip = packet.src_ip;
    desc.tuple.dst_ip = packet.dst_ip;
    desc.tuple.src_port = packet.src_port;
    desc.tuple.dst_port = packet.dst_port;
    desc.tuple.protocol = packet.protocol;
    desc.tuple.ipv6 = packet.ipv6;
    desc.tcp_seq = packet.tcp_seq;
    desc.timestamp = packet.timestamp;
    head_busy[packet.head] = 1'b1;
    waiting.push_back(packet);
    waiting_due.push_back(cycle + longint'(verdict_delay));
  endtask

  task automatic send_verdict(input int index);
    packet_t packet = waiting[index];
    int source = $urandom_range(0, SLICES - 1);
    verdict_valid[source] = 1'b1;
    verdict[source] = verdict_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    verdict[source].id.head = packet.head;
    verdict[source].id.gen = packet.gen;
    verdict[source].action = packet.action;
    verdict[source].recorded = RECORD_COUNT_W'(packet.recorded);
    verdict[source].occurrences = packet.occurrences;
    verdict[source].qualifying = packet.qualifying;
    verdict[source].deciding_sig = packet.deciding_sig;
    verdict[source].image_gen = packet.image_gen;
    for (int slot = 0; slot < RECORD_EVENTS; slot++)
      verdict[source].events[slot] = packet.events[slot];
    if (packet.action != ACTION_PASS) begin
      expected.push_back(expected_record(packet));
      alerts_sent++;
    end
    verdicts_sent++;
    head_busy[packet.head] = 1'b0;
    head_free_at[packet.head] = cycle + 8;
    waiting.delete(index);
    waiting_due.delete(index);
  endtask

  // One cycle of traffic: maybe a descriptor, maybe one due verdict
  task automatic traffic_cycle(input int desc_percent, input int alert_percent,
                               input int delay_max_cycles);
    @(negedge clk);
    idle_inputs();
    if (!rst_n) return;
    if (waiting.size() < 64 && $urandom_range(1, 100) <= desc_percent) begin
      send_descriptor(random_packet(free_head(), alert_percent), $urandom_range(3, delay_max_cycles
                      ));
    end
    foreach (waiting_due[index]) begin
      if (waiting_due[index] <= cycle) begin
        send_verdict(index);
        break;
      end
    end
  endtask

  // Every waiting packet gets its verdict
  task automatic flush_verdicts();
    while (waiting.size() > 0) traffic_cycle(0, 0, 3);
    @(negedge clk);
    idle_inputs();
  endtask

  // One alert, sent alone and given time to land or drop
  task automatic single_alert(input int settle);
    packet_t packet = random_packet(free_head(), 100);
    @(negedge clk);
    idle_inputs();
    send_descriptor(packet, 0);
    repeat (3) @(negedge clk);
    idle_inputs();
    send_verdict(0);
    @(negedge clk);
    idle_inputs();
    repeat (settle) @(negedge clk);
  endtask

  task automatic wait_quiet(input int limit);
    int waited = 0;
    while (waited < limit && (responding.size() > 0 || aw_queue.size() > 0 || expected.size() > 0 || consumer_due >= 0)) begin
      @(negedge clk);
      waited++;
      if (expected.size() > 0 && written + ring_drops + queue_drops >= alerts_sent) break;
    end
    repeat (40) @(negedge clk);
  endtask

  // Every alert is written once or counted as dropped
  task automatic check_totals(input string what);
    if (written != records_checked)
      fail($sformatf("%s: %0d records counted written, %0d seen", what, written, records_checked));
    if (alerts_sent != written + ring_drops + queue_drops)
      fail($sformatf(
           "%s: %0d alerts, %0d written, %0d ring drops, %0d queue drops",
           what,
           alerts_sent,
           written,
           ring_drops,
           queue_drops
           ));
    if (records_skipped + expected.size() != ring_drops + queue_drops)
      fail($sformatf(
           "%s: %0d records missing, %0d counted as dropped",
           what,
           records_skipped + expected.size(),
           ring_drops + queue_drops
           ));
    if (drop_irq_pulses != ring_drops + queue_drops)
      fail($sformatf(
           "%s: %0d drop interrupt events for %0d drops",
           what,
           drop_irq_pulses,
           ring_drops + queue_drops
           ));
    if (write_errors != error_responses)
      fail($sformatf("%s: %0d error responses, %0d counted", what, error_responses, write_errors));
  endtask

  task automatic clear_tallies();
    expected.delete();
    alerts_sent = 0;
    written = 0;
    ring_drops = 0;
    queue_drops = 0;
    records_checked = 0;
    records_skipped = 0;
    drop_irq_pulses = 0;
    write_errors = 0;
    error_responses = 0;
    irq_pulses = 0;
  endtask

  task automatic set_ring(input longint unsigned base, input int unsigned size);
    @(negedge clk);
    ring_size = '0;
    size_now  = 0;
    repeat (4) @(negedge clk);
    ring_base = base;
    ring_consumer = '0;
    base_now = base;
    size_now = size;
    seen = 0;
    consumer_due = -1;
    // Register writes are at least three cycles apart on the bus
    repeat (3) @(negedge clk);
    ring_size = RING_SIZE_W'(size);
    repeat (2) @(negedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    waiting.delete();
    waiting_due.delete();
    foreach (head_busy[head]) head_busy[head] = 1'b0;
    reset_host();
    // One response of a write from before the reset is still to come, and
    // the unit must ignore it
    begin
      burst_t stale;
      stale.address = 64'h0000_00DE_AD00_0000;
      for (int beat = 0; beat < 4; beat++) stale.beats.push_back('0);
      stale.due = 0;
      stale.response = 2'b00;
      responding.push_back(stale);
    end
    repeat (cycles) begin
      @(negedge clk);
      if (host_awvalid || host_wvalid || host_bready || count_written || irq_written)
        fail("output active in reset");
    end
  endtask

  // Modes
  task automatic run_random(input int packets);
    int alert_percent;
    if (!$value$plusargs("alert_percent=%d", alert_percent)) alert_percent = 30;
    if (!$value$plusargs("drain_max=%d", drain_delay_max)) drain_delay_max = 30;
    aw_ready_percent = 70;
    w_ready_percent = 70;
    delay_min = 0;
    delay_max = 60;
    while (verdicts_sent < packets) traffic_cycle(25, alert_percent, 40);
    flush_verdicts();
    wait_quiet(20000);
    check_totals("random");
    if (records_checked < packets / 20)
      fail($sformatf("only %0d records written", records_checked));
  endtask

  task automatic run_full();
    drain = 1'b0;
    set_ring(BASE_FIRST, 8);
    delay_max = 20;
    // A ring of eight entries holds three records
    repeat (6) single_alert(60);
    if (written != 3 || ring_drops != 3)
      fail($sformatf("full ring: %0d written, %0d dropped, expected 3 and 3", written, ring_drops));
    // Software catches up, and three more fit
    @(negedge clk);
    ring_consumer = RING_INDEX_W'(seen);
    repeat (3) single_alert(60);
    if (written != 6 || ring_drops != 3)
      fail($sformatf("after drain: %0d written, %0d dropped, expected 6 and 3", written, ring_drops
           ));
    // Off: every alert is dropped
    @(negedge clk);
    ring_size = '0;
    size_now  = 0;
    repeat (2) single_alert(40);
    if (ring_drops != 5) fail($sformatf("ring off: %0d dropped, expected 5", ring_drops));
    if (ring_producer != 0) fail("producer index not zero with the ring off");
    check_totals("full");
  endtask

  task automatic run_overflow();
    localparam int unsigned KEPT = ALERT_QUEUE_DEPTH + 1;
    localparam int unsigned SENT = KEPT + 16;
    packet_t packet;
    aw_ready_percent = 0;
    // Alerts on consecutive cycles against a stalled host: the queue keeps
    // its depth and the writer holds one more
    for (int index = 0; index < SENT; index++) begin
      packet = random_packet(free_head(), 100);
      @(negedge clk);
      idle_inputs();
      send_descriptor(packet, 0);
    end
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    for (int index = 0; index < SENT; index++) begin
      @(negedge clk);
      idle_inputs();
      send_verdict(0);
    end
    @(negedge clk);
    idle_inputs();
    repeat (20) @(negedge clk);
    if (queue_drops != SENT - KEPT)
      fail($sformatf("queue drops %0d, expected %0d", queue_drops, SENT - KEPT));
    aw_ready_percent = 100;
    wait_quiet(20000);
    if (written != KEPT) fail($sformatf("%0d written after overflow, expected %0d", written, KEPT));
    if (records_skipped != 0)
      fail($sformatf("a record other than the first %0d was written", KEPT));
    check_totals("overflow");
  endtask

  task automatic run_coalesce_count();
    coalesce_check = 1'b1;
    @(negedge clk);
    coalesce_count = 16'd3;
    coalesce_time  = 0;
    repeat (4) @(negedge clk);
    repeat (7) single_alert(50);
    wait_quiet(2000);
    if (irq_pulses != 2) fail($sformatf("%0d interrupts for 7 records by threshold 3", irq_pulses));
    if (unsignalled != 1) fail($sformatf("%0d records unsignalled, expected 1", unsignalled));
    check_totals("coalesce count");
  endtask

  task automatic run_coalesce_time();
    coalesce_check = 1'b1;
    time_step_max  = 5;
    @(negedge clk);
    coalesce_count = 16'd0;
    coalesce_time  = 32'd200;
    repeat (4) @(negedge clk);
    // Groups of records with gaps longer and shorter than the wait
    for (int group = 0; group < 8; group++) begin
      repeat ($urandom_range(1, 3)) single_alert($urandom_range(5, 30));
      repeat ($urandom_range(20, 150)) @(negedge clk);
    end
    wait_quiet(2000);
    repeat (200) @(negedge clk);
    if (irq_pulses < 3) fail($sformatf("only %0d time interrupts", irq_pulses));
    if (unsignalled != 0) fail($sformatf("%0d records never signalled", unsignalled));
    // Both on: whichever comes first
    @(negedge clk);
    coalesce_count = 16'd4;
    coalesce_time  = 32'd300;
    repeat (4) @(negedge clk);
    for (int group = 0; group < 6; group++) begin
      repeat ($urandom_range(1, 6)) single_alert($urandom_range(5, 30));
      repeat ($urandom_range(20, 150)) @(negedge clk);
    end
    wait_quiet(2000);
    repeat (200) @(negedge clk);
    if (unsignalled != 0) fail($sformatf("%0d records never signalled", unsignalled));
    check_totals("coalesce time");
  endtask

  task automatic run_error();
    error_percent = 20;
    delay_max = 30;
    repeat (12) single_alert(10);
    wait_quiet(5000);
    if (error_responses == 0) fail("no error response was drawn");
    check_totals("error responses");
  endtask

  task automatic run_ring_switch();
    // Three records in flight when the ring is switched off are never published
    delay_min = 200;
    delay_max = 200;
    repeat (3) single_alert(0);
    repeat (40) @(negedge clk);
    if (written != 0) fail("a record was published before its responses");
    @(negedge clk);
    ring_size = '0;
    size_now  = 0;
    repeat (400) @(negedge clk);
    if (written != 0 || ring_drops != 3)
      fail($sformatf(
           "ring off in flight: %0d written, %0d dropped, expected 0 and 3", written, ring_drops));
    for (int index = 0; index < 3; index++) void'(expected.pop_front());
    records_skipped += 3;
    // A new ring starts at entry 0
    delay_min = 0;
    delay_max = 20;
    set_ring(BASE_SECOND, 32);
    repeat (5) single_alert(40);
    wait_quiet(2000);
    if (written != 5) fail($sformatf("%0d written in the new ring, expected 5", written));
    // Switched to another ring and back on while three records wait for
    // their responses, which then arrive behind the new ring's first records
    delay_min = 200;
    delay_max = 200;
    repeat (3) single_alert(0);
    repeat (40) @(negedge clk);
    delay_min = 0;
    delay_max = 20;
    set_ring(BASE_FIRST, 16);
    for (int index = 0; index < 3; index++) void'(expected.pop_front());
    records_skipped += 3;
    repeat (5) single_alert(10);
    wait_quiet(2000);
    if (written != 10 || ring_drops != 6)
      fail($sformatf(
           "after the switch: %0d written, %0d dropped, expected 10 and 6", written, ring_drops));
    check_totals("ring switch");
  endtask

  task automatic run_reset(input int packets);
    aw_ready_percent = 70;
    w_ready_percent = 70;
    delay_min = 10;
    delay_max = 60;
    while (verdicts_sent < packets / 2) traffic_cycle(40, 60, 40);
    // Reset with traffic in flight and responses outstanding
    apply_reset(5);
    clear_tallies();
    @(negedge clk);
    rst_n = 1'b1;
    ring_consumer = '0;
    seen = 0;
    consumer_due = -1;
    // A descriptor in the first cycle out of reset, and its alert
    begin
      packet_t packet = random_packet(free_head(), 100);
      idle_inputs();
      send_descriptor(packet, 0);
      @(negedge clk);
      idle_inputs();
      if (ring_producer != 0) fail("producer index not zero after reset");
      @(negedge clk);
      send_verdict(0);
    end
    while (verdicts_sent < packets) traffic_cycle(40, 60, 40);
    flush_verdicts();
    wait_quiet(20000);
    if (records_checked == 0) fail("nothing written after reset");
    check_totals("after reset");
  endtask

  initial begin
    string mode;
    int seed;
    int packets;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("packets=%d", packets)) packets = 2000;
    void'($urandom(seed));

    foreach (head_busy[head]) begin
      head_busy[head] = 1'b0;
      head_free_at[head] = 0;
    end
    time_ns = 64'd5000;
    idle_inputs();
    desc = '0;
    ring_base = BASE_FIRST;
    ring_size = RING_SIZE_W'(16);
    ring_consumer = '0;
    coalesce_count = 16'd1;
    coalesce_time = '0;
    reset_host();

    // Reset for several cycles from a random start state
    repeat (6) begin
      @(negedge clk);
      if (host_awvalid || host_wvalid || host_bready) fail("output active in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    case (mode)
      "random": run_random(packets);
      "full": run_full();
      "overflow": run_overflow();
      "coalesce_count": run_coalesce_count();
      "coalesce_time": run_coalesce_time();
      "error": run_error();
      "ring_switch": run_ring_switch();
      "reset": run_reset(packets);
      default: $fatal(1, "unknown mode %s", mode);
    endcase

    $display("alerts %0d, records checked %0d, ring drops %0d, queue drops %0d, interrupts %0d",
             alerts_sent, records_checked, ring_drops, queue_drops, irq_pulses);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
