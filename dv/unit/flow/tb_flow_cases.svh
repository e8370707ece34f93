// Directed and random cases of the flow-tracker testbench

// A frame with a MAC error carrying the tuple of a tracked flow
function automatic int add_mac_error(int flow, int len);
  int number;
  packet_t packet;
  number = add_packet(-1, 32'h0, len, 0, 0, ACTION_PASS, 1, 0);
  packet = packets[number];
  packet.mac_error = 1;
  packet.tuple_flow = flow;
  packets[number] = packet;
  return number;
endfunction

// A segment at a given sequence number, outside the flow's own stream
function automatic int add_at(int flow, logic [31:0] seq, int len, action_e action = ACTION_PASS,
                              bit hold = 0);
  return add_packet(flow, seq, len, 0, 1, action, 0, hold);
endfunction

// Starts the flow's stream where add_next would, so that no sequence number
// is left unknown in four-state simulation
function automatic logic [31:0] stream_seq(int flow);
  flow_model model;
  model = flow_of(flow);
  if (!model.seq_started) begin
    model.seq_started = 1;
    model.next_seq = 32'(flow) * 32'h0001_0003 + 32'hffff_f000;
  end
  return model.next_seq;
endfunction

task automatic case_basic();
  // Interleaved flows, untracked classes, back-to-back packets of one flow
  for (int round = 0; round < 6; round++) begin
    for (int flow = 0; flow < 8; flow++) begin
      void'(add_next(flow, 40 + flow));
      if (flow == 0) void'(add_next(flow, 20));
    end
    void'(add_packet(-1, 0, 30, 0, 0, ACTION_PASS, 0, 0));
  end
  wait_done();
  if (dram_model.reads != 0) fail("DRAM read without an eviction");
endtask

task automatic case_new_pair();
  // Two back-to-back packets of one new flow, TCP and UDP
  for (int flow = 100; flow < 112; flow++) begin
    void'(add_next(flow, 64));
    void'(add_next(flow, 64));
  end
  wait_done();
endtask

task automatic case_joined_miss();
  longint misses;
  longint joins;
  // Enough flows to push flow 0 out of the cache
  for (int flow = 0; flow < 1400; flow++) void'(add_next(flow, 10));
  wait_done();
  misses = counts[CNT_FLOW_MISSES];
  joins = counts[CNT_FLOW_JOINS];
  for (int index = 0; index < 3; index++) void'(add_next(0, 100));
  wait_done();
  if (counts[CNT_FLOW_MISSES] - misses != 1 || counts[CNT_FLOW_JOINS] - joins != 2) begin
    fail($sformatf("three packets of an evicted flow: %0d misses and %0d joins, expected 1 and 2",
                   counts[CNT_FLOW_MISSES] - misses, counts[CNT_FLOW_JOINS] - joins));
  end
endtask

task automatic case_set_full();
  int held[4];
  int finished_before;
  // Flows installed 0, 256, 512, 768 and 1024 share set 0 (records come from the pool in order)
  for (int flow = 0; flow <= 1024; flow++) begin
    int number;
    number = add_next(flow, 10, ACTION_PASS, (flow % FLOW_SETS) == 0 && flow < 1024);
    if ((flow % FLOW_SETS) == 0 && flow < 1024) held[flow/FLOW_SETS] = number;
  end
  for (int flow = 2000; flow < 2100; flow++) void'(add_next(flow, 10));
  repeat (6000) @(posedge clk);
  if (counts[CNT_FLOW_SET_FULL] == 0) fail("the fifth flow of a set did not wait");
  finished_before = finished;
  if (packets[held[0] + 1].step == STEP_OUT && finished_before < 1000) begin
    fail("side path stopped while a lookup waited for its set");
  end
  release_held(held[0]);
  repeat (200) @(posedge clk);
  for (int index = 1; index < 4; index++) release_held(held[index]);
  wait_done();
endtask

task automatic case_evict_remiss();
  // Fill every way, then each new flow evicts a dirty record that is missed again at once,
  // while its write response is held back
  for (int flow = 0; flow < FLOW_SETS * FLOW_WAYS; flow++) void'(add_next(flow, 10));
  wait_done();
  for (int flow = 0; flow < 300; flow++) begin
    void'(add_next(FLOW_SETS * FLOW_WAYS + flow, 10));
    void'(add_next(flow, 10));
  end
  wait_done();
  if (dram_model.reads < 250 || dram_model.writes < 250) begin
    fail($sformatf("%0d reads and %0d writes, expected most of 300 flows evicted and missed again",
                   dram_model.reads, dram_model.writes));
  end
endtask

task automatic case_drop_flow();
  int first;
  // TCP and UDP: the verdict of packet 1 comes after packet 2 is looked up
  for (int flow = 3; flow <= 5; flow += 2) begin
    first = add_next(flow, 50, ACTION_DROP_FLOW, 1);
    void'(add_next(flow, 50));
    void'(add_next(flow, 0));
    repeat (300) @(posedge clk);
    release_held(first);
    wait_done();
  end
endtask

task automatic case_dropped_range();
  logic [31:0] seq2;
  int second;
  void'(add_next(0, 100));
  seq2 = stream_seq(0);
  second = add_next(0, 100, ACTION_DROP, 1);
  // Resend before the verdict, then after it, then a partial overlap and a later segment
  void'(add_at(0, seq2, 100));
  repeat (300) @(posedge clk);
  release_held(second);
  wait_done();
  void'(add_at(0, seq2, 100));
  void'(add_at(0, seq2 + 50, 100));
  void'(add_at(0, seq2 + 200, 100));
  wait_done();
  if (counts[CNT_TCP_DROPPED_RESEND] < 2) fail("resends of a dropped segment were not dropped");
endtask

// The model must expect the drop named here, so that the monitor's compare
// with the tracker's result checks the range rule and not just agreement
task automatic expect_range_drop(int number, bit expected, string what);
  if (packets[number].expect_drop_range != expected) begin
    fail($sformatf("%s: the flow model expects drop_range %0d", what,
                   packets[number].expect_drop_range));
  end
endtask

task automatic case_dropped_resend();
  logic [31:0] base;
  int p1;
  int p2;
  int resend_early;
  int resend_p1;
  int resend_p2;
  int after;
  int earlier_drop;
  int inside_hull;
  int resend_b;
  int below;
  int wide_first;
  int wide_second;
  int wide_old;
  int wide_new;
  int narrow_old;
  int narrow_middle;
  int rounds;

  // Two drops of one flow, the first resent before and after the second's
  // verdict. Flow 0 starts 4,096 bytes below the sequence wrap.
  void'(add_next(0, 9));
  p1 = add_next(0, 10, ACTION_DROP);
  p2 = add_next(0, 22, ACTION_DROP, 1);
  resend_early = add_at(0, packets[p1].seq, 10);
  repeat (300) @(posedge clk);
  release_held(p2);
  wait_done();
  resend_p1 = add_at(0, packets[p1].seq, 10);
  resend_p2 = add_at(0, packets[p2].seq, 22);
  after = add_next(0, 30);
  wait_done();
  expect_range_drop(resend_early, 1, "first drop resent before the second verdict");
  expect_range_drop(resend_p1, 1, "first drop resent after the second");
  expect_range_drop(resend_p2, 1, "second drop resent");
  expect_range_drop(after, 0, "segment past both drops");

  // A drop that lies before the range, with a gap between them
  base = stream_seq(1);
  void'(add_next(1, 100));
  void'(add_next(1, 100, ACTION_DROP));
  earlier_drop = add_at(1, base + 10, 20, ACTION_DROP);
  inside_hull = add_at(1, base + 40, 20);
  resend_b = add_at(1, base + 100, 100);
  below = add_at(1, base, 10);
  wait_done();
  expect_range_drop(earlier_drop, 0, "earlier drop outside the range");
  expect_range_drop(inside_hull, 1, "gap between the earlier drop and the range");
  expect_range_drop(resend_b, 1, "range resent after an earlier drop");
  expect_range_drop(below, 0, "segment just below the hull");

  // A hull of 2^31 bytes or more is replaced by the new drop alone
  base = stream_seq(3);
  wide_first = add_next(3, 100, ACTION_DROP);
  wide_second = add_at(3, base + 32'h7fff_ffc0, 100, ACTION_DROP);
  wide_old = add_at(3, base, 100);
  wide_new = add_at(3, base + 32'h7fff_ffc0, 100);
  wait_done();
  expect_range_drop(wide_first, 0, "first drop of a fresh flow");
  expect_range_drop(wide_second, 0, "far drop");
  expect_range_drop(wide_old, 0, "range given up for a hull of 2^31 bytes");
  expect_range_drop(wide_new, 1, "drop that replaced the range");

  // Just below 2^31 the hull is kept
  base = stream_seq(4);
  void'(add_next(4, 100, ACTION_DROP));
  void'(add_at(4, base + 32'h7fff_ff00, 100, ACTION_DROP));
  narrow_old = add_at(4, base, 100);
  narrow_middle = add_at(4, base + 32'h4000_0000, 100);
  wait_done();
  expect_range_drop(narrow_old, 1, "first drop inside a hull below 2^31 bytes");
  expect_range_drop(narrow_middle, 1, "middle of a hull below 2^31 bytes");

  // Completions of one flow one and two cycles apart, so a drop widens the
  // range that the drop just ahead of it set. Held packets of other flows,
  // released together, queue the completions up.
  near_forwards = 0;
  far_forwards = 0;
  for (rounds = 0; rounds < 30 && (near_forwards < 2 || far_forwards < 2); rounds++) begin
    int flow;
    int head;
    int held[$];
    logic [31:0] start;
    flow = 6 + 3 * rounds;
    for (int other = 0; other < 24; other++) held.push_back(add_next(200 + other, 20, ACTION_PASS, 1));
    head = add_next(flow, 40, ACTION_PASS, 1);
    start = stream_seq(flow);
    void'(add_next(flow, 50, ACTION_DROP));
    void'(add_at(flow, start - 100, 50, ACTION_DROP));
    void'(add_at(flow, start - 200, 20, ACTION_DROP));
    void'(add_at(flow, start - 30, 10));
    void'(add_at(flow, start - 150, 10));
    repeat (200) @(posedge clk);
    foreach (held[index]) release_held(held[index]);
    release_held(head);
    wait_done();
  end
  $display("dropped_resend: %0d ranges widened on the forward of the drop ahead, %0d on the one before, in %0d rounds",
           near_forwards, far_forwards, rounds);
  if (near_forwards == 0 || far_forwards == 0) fail("a range forward was not exercised");
endtask

task automatic case_mac_error();
  logic [31:0] seq;
  // A MAC-error frame, an overload forward and an overload drop between in-order segments
  void'(add_next(0, 100));
  seq = stream_seq(0);
  void'(add_mac_error(0, 100));
  void'(add_at(0, seq + 32'h4000_0000, 100, ACTION_PASS));
  begin
    int number;
    packet_t packet;
    number = add_packet(0, seq, 100, 0, 0, ACTION_PASS, 0, 0);
    number = add_packet(0, seq, 100, 0, 0, ACTION_PASS, 1, 0);
  end
  wait_done();
endtask

task automatic case_mac_error_unscanned();
  logic [31:0] seq;
  void'(add_next(6, 100));
  seq = stream_seq(6);
  void'(add_mac_error(6, 100));
  void'(add_packet(6, seq, 100, 0, 0, ACTION_PASS, 0, 0));
  void'(add_packet(6, seq, 100, 0, 0, ACTION_PASS, 1, 0));
  void'(add_next(6, 100));
  void'(add_next(6, 100));
  wait_done();
endtask

task automatic case_reset_dram();
  longint reads;
  longint closed;
  for (int flow = 0; flow < 1500; flow++) void'(add_next(flow, 10));
  for (int flow = 0; flow < 1500; flow++) void'(add_next(flow, 10));
  wait_done();
  if (dram_model.writes == 0) fail("no record reached DRAM before the reset");
  in_reset = 1;
  rst_n <= 1'b0;
  dram_model.flush();
  repeat (4) @(posedge clk);
  clear_model();
  rst_n <= 1'b1;
  in_reset = 0;
  closed = 0;
  @(posedge clk);
  while (!index_ready) begin
    closed++;
    if (desc_ready) fail("descriptors taken before the index clear ended");
    @(posedge clk);
  end
  if (closed < FLOW_ROWS) fail($sformatf("index ready after %0d cycles", closed));
  last_progress = tb_cycle;
  reads = dram_model.reads;
  for (int flow = 0; flow < 1000; flow++) void'(add_next(flow, 10));
  wait_done();
  if (dram_model.reads != reads) fail("a record was read from DRAM after reset without an install");
endtask

// Reset while misses wait for DRAM and dirty records sit in the cache, then
// new flows take the same records from the pool. Every tag row must have
// been written invalid, so each new flow installs without a DRAM read and
// without the old flow's key, TCP state or carry.
task automatic case_reset_pending();
  longint reads;
  longint closed;
  int open_at_reset;
  int dirty_at_reset;
  for (int flow = 0; flow < 1500; flow++) void'(add_next(flow, 10));
  wait_done();
  if (dram_model.writes == 0) fail("no record reached DRAM before the reset");
  // Evicted flows miss again, among new flows that evict dirty records, with
  // reads slow enough that misses are still open at the reset
  dram_model.read_latency = 400;
  for (int flow = 0; flow < 60; flow++) begin
    void'(add_next(flow, 10));
    void'(add_next(flow + 5000, 10));
  end
  open_at_reset = 0;
  for (int cycle = 0; cycle < 2000 && open_at_reset < 4; cycle++) begin
    @(posedge clk);
    open_at_reset = int'(dut.misses_open);
  end
  dirty_at_reset = $countones(dut.u_cache.dirty_q);
  $display("reset_pending: reset with %0d misses open and %0d dirty entries", open_at_reset,
           dirty_at_reset);
  if (open_at_reset < 4) fail("fewer than four misses open at the reset");
  if (dirty_at_reset == 0) fail("no dirty entry at the reset");
  in_reset = 1;
  rst_n <= 1'b0;
  dram_model.flush();
  repeat (3) @(posedge clk);
  clear_model();
  rst_n <= 1'b1;
  in_reset = 0;
  closed = 0;
  @(posedge clk);
  while (!index_ready) begin
    closed++;
    if (desc_ready) fail("descriptors taken before the clear ended");
    @(posedge clk);
  end
  if (closed < FLOW_SETS) fail($sformatf("ready after %0d cycles, before every tag row", closed));
  last_progress = tb_cycle;
  reads = dram_model.reads;
  // Other keys on the same records, two packets each back to back, few
  // enough that nothing is evicted: the second packet must hit
  for (int flow = 20000; flow < 21000; flow++) begin
    void'(add_next(flow, 10));
    void'(add_next(flow, 10));
  end
  wait_done();
  if (dram_model.reads != reads) fail("a record was read from DRAM after reset without an install");
  if (dut.misses_open != 0) fail("a miss from before the reset is still open");
endtask

// Overload at the tracker's head: lookups that would read DRAM or install a
// new flow leave untracked with the policy's fate, hits go on
function automatic int add_shed(int flow, bit scan, bit drop);
  int number;
  number = add_packet(-1, stream_seq(flow), 40, 0, 0, ACTION_PASS, 0, 0);
  packets[number].pass_flow = flow;
  packets[number].shed = scan;
  packets[number].shed_drop = scan && drop;
  expected_counts[CNT_FLOW_LOOKUPS]++;
  if (scan) expected_counts[drop ? CNT_FLOW_OVERLOAD_DROP : CNT_FLOW_OVERLOAD_FORWARD]++;
  return number;
endfunction

task automatic case_overload();
  longint reads;
  // Cached flows, and flows 0 to 7 pushed out of the cache to DRAM
  for (int flow = 0; flow < 8; flow++) void'(add_next(flow, 30));
  for (int flow = 1000; flow < 2400; flow++) void'(add_next(flow, 10));
  for (int flow = 2400; flow < 2408; flow++) void'(add_next(flow, 30));
  wait_done();
  reads = dram_model.reads;
  overload_active <= 1'b1;
  fail_closed <= 1'b0;
  repeat (2) @(posedge clk);
  // Hits go on, misses and new flows are forwarded unscanned
  for (int flow = 2400; flow < 2408; flow++) void'(add_next(flow, 30));
  for (int flow = 0; flow < 8; flow++) void'(add_shed(flow, 1, 0));
  for (int flow = 3000; flow < 3008; flow++) void'(add_shed(flow, 1, 0));
  // An unscanned packet keeps its own fate
  void'(add_shed(3100, 0, 0));
  void'(add_shed(3101, 0, 0));
  wait_done();
  // Fail closed: dropped instead
  fail_closed <= 1'b1;
  repeat (2) @(posedge clk);
  for (int flow = 3200; flow < 3204; flow++) void'(add_shed(flow, 1, 1));
  void'(add_shed(4, 1, 1));
  for (int flow = 2400; flow < 2404; flow++) void'(add_next(flow, 30));
  wait_done();
  if (dram_model.reads != reads) fail("a DRAM read while overloaded");
  overload_active <= 1'b0;
  fail_closed <= 1'b0;
  repeat (2) @(posedge clk);
  // Afterwards the same flows are read back or installed as usual
  for (int flow = 0; flow < 8; flow++) void'(add_next(flow, 30));
  for (int flow = 3000; flow < 3008; flow++) void'(add_next(flow, 30));
  wait_done();
  if (dram_model.reads == reads) fail("no flow read back after the overload");
  check_counter(CNT_FLOW_OVERLOAD_FORWARD, "FLOW_OVERLOAD_FORWARD");
  check_counter(CNT_FLOW_OVERLOAD_DROP, "FLOW_OVERLOAD_DROP");
  if (counts[CNT_FLOW_OVERLOAD_FORWARD] != 16 || counts[CNT_FLOW_OVERLOAD_DROP] != 5) begin
    fail("overload counters differ from the sixteen forwards and five drops sent");
  end
endtask

task automatic case_new_flows(int preload, bit check_rate = 1);
  longint start;
  longint reads;
  real rate;
  for (int flow = 0; flow < preload; flow++) void'(add_next(flow + 100000, 18));
  wait_done(1_000_000);
  reads = dram_model.reads;
  first_send_cycle = -1;
  for (int flow = 0; flow < 4096; flow++) void'(add_next(flow, 18));
  wait_done(1_000_000);
  rate = real'(last_out_cycle - first_send_cycle) / 4096.0;
  $display("4,096 new flows after %0d: %0.2f cycles per packet, %0d collisions", preload, rate,
           counts[CNT_FLOW_COLLISION]);
  if (preload == 0 && dram_model.reads != reads) fail("new flows read DRAM");
  if (check_rate && rate > 2.69) fail($sformatf("%0.2f cycles per new flow, 148.8 Mpps needs 2.69", rate));
  if (preload > 0 && counts[CNT_FLOW_COLLISION] == 0) fail("a full pool displaced nothing");
  if (preload > 0 && counts[CNT_FLOW_FALSE_MATCHES] == 0) fail("no fingerprint false match seen");
  $display("%0d fingerprint false matches, %0d flows stashed", counts[CNT_FLOW_FALSE_MATCHES],
           counts[CNT_FLOW_STASHED]);
endtask

task automatic case_tcp_cases();
  logic [31:0] seq;
  // Flow 0 starts just below 2^32, so its stream wraps
  void'(add_next(0, 1000));
  void'(add_next(0, 1000));
  seq = stream_seq(0);
  void'(add_next(0, 3000));
  void'(add_next(0, 1000));
  void'(add_at(0, seq, 1000));
  void'(add_at(0, seq + 2000, 3000));
  void'(add_at(0, seq + 9000, 100));
  void'(add_at(0, seq + 9100, 0));
  void'(add_at(0, seq + 9100, 10));
  // SYN restarts the expected sequence
  void'(add_packet(0, 32'h1234_0000, 0, 1, 1, ACTION_PASS, 0, 0));
  void'(add_at(0, 32'h1234_0001, 50));
  void'(add_at(0, 32'h1234_0033, 50));
  wait_done();
  if (counts[CNT_TCP_GAP] == 0 || counts[CNT_TCP_OVERLAP] == 0 ||
      counts[CNT_TCP_RETRANSMIT] == 0 || counts[CNT_FLOW_TCP_IN_ORDER] < 4) begin
    fail("a case of the TCP table was not reached");
  end
endtask

task automatic case_stash();
  longint collisions;
  // Tiny build: 64 row entries, so flows spill into the stash and then displace idle flows
  for (int flow = 0; flow < 110; flow++) void'(add_next(flow, 10));
  wait_done();
  for (int flow = 0; flow < 110; flow++) void'(add_next(flow, 10));
  wait_done();
  if (counts[CNT_FLOW_STASHED] < 30) fail("the stash was hardly used");
  if (counts[CNT_FLOW_COLLISION] != 0) fail("displacement before the stash was full");
  for (int flow = 200; flow < 300; flow++) void'(add_next(flow, 10));
  wait_done();
  collisions = counts[CNT_FLOW_COLLISION];
  if (collisions == 0) fail("a full stash displaced nothing");
  // Displaced flows come back as new flows and the model follows them, which it can see
  // only for TCP, so UDP flows stay out of this part
  allow_displaced = 1;
  for (int round = 0; round < 3; round++) begin
    for (int flow = 0; flow < 110; flow++) begin
      if (!flow_is_tcp(flow) || !flow_is_tcp(flow + 200)) continue;
      void'(add_next(flow, 10));
      void'(add_next(flow + 200, 10));
    end
    wait_done();
  end
  $display("stash: %0d stashed, %0d displaced, %0d restarts seen", counts[CNT_FLOW_STASHED],
           counts[CNT_FLOW_COLLISION], restarts_seen);
endtask

task automatic case_displace_busy();
  int held[$];
  // Tiny build: more flows than row and stash entries, every one with a packet held in flight,
  // so the last new flows find no idle victim and wait
  for (int flow = 0; flow < 240; flow++) begin
    if (!flow_is_tcp(flow)) continue;
    held.push_back(add_next(flow, 10, ACTION_PASS, 1));
  end
  repeat (3000) @(posedge clk);
  if (counts[CNT_FLOW_COLLISION] != 0) fail("a flow with a packet in flight was displaced");
  if (counts[CNT_FLOW_NEW] == expected_counts[CNT_FLOW_NEW]) fail("no new flow had to wait");
  foreach (held[index]) release_held(held[index]);
  wait_done();
  if (counts[CNT_FLOW_COLLISION] == 0) fail("no flow was displaced after the release");
endtask

task automatic case_timeout();
  // Idle longer than the timeout: restarts in place, counted as a timeout.
  // The table sweep is stopped, or it could free the flows first.
  flow_timeout = 2;
  flow_sweep_interval = 0;
  void'(add_next(0, 10));
  void'(add_next(1, 10));
  wait_done();
  time_offset += 64'd4 << 20;
  flow_of(0).expired = 1;
  flow_of(1).expired = 1;
  void'(add_next(0, 10));
  void'(add_next(1, 10));
  wait_done();
endtask

task automatic case_random(int flows_used, int count, bit with_reset);
  for (int part = 0; part < (with_reset ? 2 : 1); part++) begin
    for (int index = 0; index < count; index++) begin
      int flow;
      int kind;
      int len;
      action_e action;
      bit scan;
      bit dropped;
      flow = $urandom_range(flows_used - 1);
      kind = $urandom_range(99);
      len = $urandom_range(99) < 10 ? 0 : $urandom_range(1, 1400);
      action = ACTION_PASS;
      case ($urandom_range(99))
        0, 1, 2: action = ACTION_DROP;
        3: action = ACTION_DROP_FLOW;
        4, 5, 6, 7: action = ACTION_ALERT;
        default: ;
      endcase
      scan = $urandom_range(99) < 95;
      dropped = $urandom_range(99) < 3;
      if (kind < 5) begin
        void'(add_packet(-1, 0, len, 0, 0, ACTION_PASS, 0, 0));
      end else if (kind < 8) begin
        void'(add_mac_error(flow, len));
      end else if (kind < 12) begin
        void'(add_at(flow, stream_seq(flow) + 32'($urandom_range(1, 5000)), len, action));
      end else if (kind < 16) begin
        void'(add_at(flow, stream_seq(flow) - 32'($urandom_range(1, 3000)), len, action));
      end else if (kind < 18) begin
        flow_model model;
        model = flow_of(flow);
        void'(add_packet(flow, stream_seq(flow), len, 1, scan, action, dropped, 0));
        model.next_seq = model.next_seq + 32'(len) + 1;
      end else begin
        flow_model model;
        int number;
        model = flow_of(flow);
        if (!model.seq_started) void'(stream_seq(flow));
        number = add_packet(flow, flow_of(flow).next_seq, len, 0, scan, action, dropped, 0);
        if (!model.seq_started) begin
          model.seq_started = 1;
          model.next_seq = packets[number].seq;
        end
        model.next_seq = model.next_seq + 32'(len);
      end
    end
    if (with_reset && part == 0) begin
      repeat (count) @(posedge clk);
      apply_reset(3 + $urandom_range(8));
    end else begin
      wait_done(2_000_000);
    end
  end
endtask

task automatic case_random_aging();
  // Tiny build, where the aging sweep steps every 4 cycles: rounds of random traffic on a
  // moving window of flows with idle gaps, so entries age out beside live ones and come back
  desc_percent = 90;
  ready_percent = 70;
  for (int round = 0; round < 8; round++) begin
    int base;
    base = $urandom_range(40);
    for (int index = 0; index < 300; index++) begin
      int flow;
      flow = base + $urandom_range(19);
      if ($urandom_range(99) < 10) begin
        void'(add_at(flow, stream_seq(flow) + 32'($urandom_range(1, 5000)), 40));
      end else begin
        void'(add_next(flow, $urandom_range(99) < 10 ? 0 : $urandom_range(1, 1400),
                       $urandom_range(99) < 3 ? ACTION_DROP : ACTION_PASS));
      end
    end
    wait_done(2_000_000);
    repeat ($urandom_range(300, 3000)) @(posedge clk);
    last_progress = tb_cycle;
  end
  $display("aging under traffic: %0d entries freed, %0d DRAM reads", counts[CNT_FLOW_AGED],
           dram_model.reads);
  if (counts[CNT_FLOW_AGED] == 0) fail("the aging sweep freed nothing");
  if (dram_model.reads == 0) fail("no flow came back to a freed entry");
endtask

// Rows and fingerprint of a flow, computed as the tracker's hash stage does
typedef struct {
  int left;
  int right;
  int fingerprint;
} flow_place_t;

function automatic flow_place_t flow_place(int flow);
  five_tuple_t tuple;
  logic [9:0][31:0] words;
  logic [2:0][31:0] folded;
  flow_place_t place;
  tuple = flow_tuple(flow);
  for (int word = 0; word < 4; word++) begin
    words[word] = tuple.src_ip[32*word+:32];
    words[word+4] = tuple.dst_ip[32*word+:32];
  end
  words[8] = {tuple.src_port, tuple.dst_port};
  words[9] = {23'd0, tuple.protocol, tuple.ipv6};
  for (int hash = 0; hash < 3; hash++) begin
    folded[hash] = '0;
    for (int word = 0; word < 10; word++) begin
      logic [31:0] x;
      x = words[word] ^ (flow_seed[hash] ^ (32'h9E37_79B9 * 32'(word + 1)));
      x = x + (x << 10);
      x = x ^ (x >> 6);
      x = x + (x << 3);
      x = x ^ (x >> 11);
      x = x + (x << 15);
      x = x ^ (x >> 13);
      folded[hash] = folded[hash] ^ x;
    end
  end
  place.left = int'(folded[0][31-:FLOW_ROW_W]);
  place.right = int'(folded[1][31-:FLOW_ROW_W]);
  place.fingerprint = int'(folded[2][31-:FLOW_FINGERPRINT_W]);
  return place;
endfunction

// Record of a flow as its last packet left the tracker
function automatic int flow_record(int flow);
  int last;
  last = flow_of(flow).last_packet;
  if (last < 0 || !packets.exists(last)) return -1;
  return int'(packets[last].handle);
endfunction

function automatic bit record_cached(int record);
  for (int way = 0; way < FLOW_WAYS; way++) begin
    int entry;
    entry = (record % FLOW_SETS) * FLOW_WAYS + way;
    if (dut.u_cache.u_tags.u_flow_tags_chk.valid_q[entry] && int'(dut.u_cache.u_tags.u_flow_tags_chk.tag_q[entry]) == record / FLOW_SETS) begin
      return 1;
    end
  end
  return 0;
endfunction

// Races seen at the cache while a case watches for them
bit watch_races;
int notice_same_cycle;
int notice_cycle_before;
int fill_beside_lookup;
int displace_skipped_busy;

always @(posedge clk) begin
  if (watch_races) begin
    if (dut.u_cache.notice_dec && dut.u_cache.c1_update &&
        dut.u_cache.notice_entry == dut.u_cache.c1_entry_q) begin
      notice_same_cycle++;
    end
    if (dut.u_cache.u_c1.notice_last_q && dut.u_cache.c1_update &&
        dut.u_cache.notice_last_entry_q == dut.u_cache.c1_entry_q) begin
      notice_cycle_before++;
    end
    if (dut.u_cache.take_fill && dut.u_cache.in_valid && dut.u_cache.in_result.found &&
        dut.u_cache.in_result.record[FLOW_SET_W-1:0] == dut.u_cache.park_fill_entry[FLOW_SET_W+1:2]) begin
      fill_beside_lookup++;
    end
    if (dut.u_cache.in_valid && !dut.u_cache.in_result.found &&
        dut.u_cache.in_result.place == mgd_flow_pkg::PLACE_DISPLACE &&
        dut.u_cache.u_c0.displace_ready_q && dut.u_cache.u_c0.displace_valid_q &&
        dut.u_cache.busy_result && !dut.u_cache.in_take) begin
      displace_skipped_busy++;
    end
  end
end

task automatic check_in_flight_zero();
  for (int entry = 0; entry < FLOW_SETS * FLOW_WAYS; entry++) begin
    if (dut.u_cache.in_flight_q[entry] != 0) begin
      fail($sformatf("entry %0d holds %0d packets in flight after every release", entry,
                     dut.u_cache.in_flight_q[entry]));
    end
  end
endtask

// Every miss closed and no entry waiting for a fill
task automatic check_misses_closed();
  if (dut.u_cache.pending_q != '0) fail("an entry still waits for a fill after every packet left");
  if (dut.misses_open != 0) fail($sformatf("%0d misses open after every packet left",
                                           dut.misses_open));
endtask

task automatic case_drain_backlog();
  int chosen[$];
  int peak;
  longint misses;
  longint joins;
  // Flows pushed out of the cache, two packets each with the output held, so every miss is
  // filled with a joined lookup waiting and all 32 filled misses wait for the cache stage,
  // which takes a fill only with room for its first lookup's result
  for (int flow = 0; flow < 2048; flow++) void'(add_next(flow, 10));
  wait_done();
  for (int flow = 0; flow < 2048 && chosen.size() < FLOW_MISSES + 8; flow++) begin
    if (flow_record(flow) >= 0 && !record_cached(flow_record(flow))) chosen.push_back(flow);
  end
  if (chosen.size() < FLOW_MISSES + 8) fail("too few flows left the cache");
  misses = counts[CNT_FLOW_MISSES];
  joins  = counts[CNT_FLOW_JOINS];
  ready_percent = 0;
  foreach (chosen[index]) begin
    void'(add_next(chosen[index], 10));
    void'(add_next(chosen[index], 10));
  end
  peak = 0;
  repeat (3000) begin
    int waiting;
    @(posedge clk);
    waiting = int'(dut.u_dram.fill_count_q) + int'(dut.u_dram.fill_loaded_q) +
        int'(dut.u_dram.fill_valid_q) + int'(dut.u_cache.u_park.fill_load_q) +
        int'(dut.u_cache.u_park.fill_count_q) + int'(dut.u_cache.u_park.drain_count_q);
    if (waiting > peak) peak = waiting;
  end
  if (peak != FLOW_MISSES) fail($sformatf("%0d filled misses waited at most, expected %0d", peak,
                                          FLOW_MISSES));
  ready_percent = 100;
  wait_done();
  if (counts[CNT_FLOW_MISSES] - misses != chosen.size() ||
      counts[CNT_FLOW_JOINS] - joins != chosen.size()) begin
    fail($sformatf("%0d misses and %0d joins for %0d flows", counts[CNT_FLOW_MISSES] - misses,
                   counts[CNT_FLOW_JOINS] - joins, chosen.size()));
  end
  check_misses_closed();
  // The same flows again, now cached
  foreach (chosen[index]) void'(add_next(chosen[index], 10));
  wait_done();
  check_misses_closed();
endtask

task automatic case_empty_rows();
  int target;
  int number;
  int installed;
  longint collisions;
  flow_place_t place;
  flow_place_t other;
  // Pool emptied by flows that keep off both rows of one target flow, which then finds no
  // free record and no entry to displace and passes untracked
  target = 900000;
  place = flow_place(target);
  installed = 0;
  for (int flow = 0; installed < FLOW_RECORDS; flow++) begin
    other = flow_place(flow);
    if (other.left == place.left || other.right == place.right) continue;
    void'(add_next(flow, 18));
    installed++;
  end
  wait_done(1_000_000);
  if (counts[CNT_FLOW_NEW] != FLOW_RECORDS) fail("the pool was not emptied by new flows");
  collisions = counts[CNT_FLOW_COLLISION];
  number = add_packet(-1, 32'h100, 40, 0, 1, ACTION_PASS, 0, 0);
  packets[number].pass_flow = target;
  // The tracker counts a lookup for every TCP or UDP descriptor, passed or not
  expected_counts[CNT_FLOW_LOOKUPS]++;
  wait_done();
  if (counts[CNT_FLOW_COLLISION] - collisions != 1) begin
    fail($sformatf("%0d collisions counted for a flow with empty rows and an empty pool, expected 1",
                   counts[CNT_FLOW_COLLISION] - collisions));
  end
endtask

// Equal seeds put both rows of a flow on one row number and give the
// fingerprint the row's bits, so groups of five flows that share row and
// fingerprint are common. The fifth flow of a group meets four candidates
// and passes untracked once it has rejected three.
task automatic case_reject_limit();
  int first_seen[int];
  int members[int][$];
  int groups[$];
  int rows_used[int];
  longint false_matches;
  longint collisions;
  int number;
  flow_seed[1] = flow_seed[0];
  flow_seed[2] = flow_seed[0];
  repeat (8) @(posedge clk);
  for (int flow = 0; flow < 400000 && groups.size() < 6; flow++) begin
    flow_place_t place;
    int key;
    place = flow_place(flow);
    if (place.left != place.right) fail("equal seeds gave two row numbers");
    if (rows_used.exists(place.left)) continue;
    key = place.left * (1 << FLOW_FINGERPRINT_W) + place.fingerprint;
    members[key].push_back(flow);
    if (members[key].size() == 5) begin
      groups.push_back(key);
      rows_used[place.left] = 1;
    end
  end
  if (groups.size() < 6) fail("too few groups of five flows with one row and fingerprint");
  foreach (groups[group]) begin
    for (int member = 0; member < 4; member++) void'(add_next(members[groups[group]][member], 30));
  end
  wait_done();
  // The k-th flow of a group rejects the k-1 flows before it
  if (counts[CNT_FLOW_FALSE_MATCHES] != 6 * groups.size()) begin
    fail($sformatf("%0d false matches installing the groups, expected %0d",
                   counts[CNT_FLOW_FALSE_MATCHES], 6 * groups.size()));
  end
  if (counts[CNT_FLOW_NEW] != 4 * groups.size()) fail("a group member was not installed");
  false_matches = counts[CNT_FLOW_FALSE_MATCHES];
  collisions = counts[CNT_FLOW_COLLISION];
  foreach (groups[group]) begin
    number = add_packet(-1, 32'h100, 40, 0, 1, ACTION_PASS, 0, 0);
    packets[number].pass_flow = members[groups[group]][4];
    expected_counts[CNT_FLOW_LOOKUPS]++;
  end
  wait_done();
  if (counts[CNT_FLOW_FALSE_MATCHES] - false_matches != 4 * groups.size()) begin
    fail($sformatf("%0d false matches for the fifth flows, expected %0d",
                   counts[CNT_FLOW_FALSE_MATCHES] - false_matches, 4 * groups.size()));
  end
  if (counts[CNT_FLOW_COLLISION] - collisions != groups.size()) begin
    fail($sformatf("%0d collisions for the fifth flows, expected %0d",
                   counts[CNT_FLOW_COLLISION] - collisions, groups.size()));
  end
  // The groups' own flows still hit
  foreach (groups[group]) begin
    for (int member = 0; member < 4; member++) void'(add_next(members[groups[group]][member], 30));
  end
  wait_done();
  if (counts[CNT_FLOW_NEW] != 4 * groups.size()) fail("a group member was installed again");
endtask

task automatic case_row_pair();
  int pairs;
  int first_of_row[int];
  int pair_first[$];
  int pair_second[$];
  // Two new flows of one left row on consecutive lookups, then both again
  for (int flow = 0; flow < 4000 && pair_first.size() < 12; flow++) begin
    flow_place_t place;
    place = flow_place(flow);
    if (first_of_row.exists(place.left)) begin
      pair_first.push_back(first_of_row[place.left]);
      pair_second.push_back(flow);
      first_of_row.delete(place.left);
    end else begin
      first_of_row[place.left] = flow;
    end
  end
  foreach (pair_first[index]) begin
    void'(add_next(pair_first[index], 30));
    void'(add_next(pair_second[index], 30));
  end
  wait_done();
  foreach (pair_first[index]) begin
    void'(add_next(pair_first[index], 30));
    void'(add_next(pair_second[index], 30));
  end
  wait_done();
  pairs = pair_first.size();
  if (pairs < 12) fail("too few flows share a left row");
  if (counts[CNT_FLOW_NEW] != 2 * pairs) fail("a flow of a shared row was installed twice");
  if (counts[CNT_FLOW_STASHED] != 0) fail("a flow went to the stash on an empty index");
endtask

// Pairs of flows with one left row and one fingerprint
task automatic find_false_pairs(int wanted, ref int first[$], ref int second[$]);
  int seen[int];
  for (int flow = 0; flow < 400000 && first.size() < wanted; flow++) begin
    flow_place_t place;
    int key;
    place = flow_place(flow);
    key = place.left * (1 << FLOW_FINGERPRINT_W) + place.fingerprint;
    if (seen.exists(key)) begin
      first.push_back(seen[key]);
      second.push_back(flow);
      seen.delete(key);
    end else begin
      seen[key] = flow;
    end
  end
endtask

task automatic case_false_match();
  int first[$];
  int second[$];
  // The second flow of each pair meets the first one's entry and record first
  find_false_pairs(8, first, second);
  if (first.size() < 8) fail("too few fingerprint pairs found");
  foreach (first[index]) void'(add_next(first[index], 30));
  wait_done();
  foreach (second[index]) void'(add_next(second[index], 30));
  wait_done();
  if (counts[CNT_FLOW_FALSE_MATCHES] != first.size()) begin
    fail($sformatf("%0d false matches for %0d pairs", counts[CNT_FLOW_FALSE_MATCHES],
                   first.size()));
  end
  foreach (first[index]) begin
    void'(add_next(first[index], 30));
    void'(add_next(second[index], 30));
  end
  wait_done();
  if (counts[CNT_FLOW_NEW] != 2 * first.size()) fail("a flow of a pair was installed twice");
endtask

// Lookups on their way back at once: a lookup joins the set when C1 sends it
// back and leaves it when it leaves the tracker
int back_ids[longint];
int back_peak;
longint held_seen;

always @(posedge clk) begin
  if (!rst_n) begin
    back_ids.delete();
  end else begin
    if (dut.u_cache.rematch_push) back_ids[longint'(dut.u_cache.c1_op_q.desc.id)] = 1;
    if (dut.u_cache.out_push && back_ids.exists(longint'(dut.u_cache.out_desc.desc.id))) begin
      back_ids.delete(longint'(dut.u_cache.out_desc.desc.id));
    end
    if (back_ids.size() > back_peak) back_peak = back_ids.size();
    if (dut.u_cache.c1_held) held_seen++;
  end
end

// Groups of three flows with one left row and one fingerprint
task automatic find_false_triples(int wanted, ref int groups[$]);
  int first_seen[int];
  int second_seen[int];
  for (int flow = 0; flow < 2000000 && groups.size() < 3 * wanted; flow++) begin
    flow_place_t place;
    int key;
    place = flow_place(flow);
    key = place.left * (1 << FLOW_FINGERPRINT_W) + place.fingerprint;
    if (!first_seen.exists(key)) begin
      first_seen[key] = flow;
    end else if (!second_seen.exists(key)) begin
      second_seen[key] = flow;
    end else if (second_seen[key] >= 0) begin
      groups.push_back(first_seen[key]);
      groups.push_back(second_seen[key]);
      groups.push_back(flow);
      second_seen[key] = -1;
    end
  end
endtask

task automatic case_rematch_fill();
  int groups[$];
  int triples;
  int peak;
  // The first flow of each group is installed, then the other two arrive back to back with
  // the output throttled, so the third rejects one or two candidates
  find_false_triples(16, groups);
  triples = groups.size() / 3;
  if (triples < 16) fail("too few flows share a row and a fingerprint");
  for (int group = 0; group < triples; group++) void'(add_next(groups[3*group], 30));
  wait_done();
  ready_percent = 40;
  back_peak = 0;
  for (int group = 0; group < triples; group++) begin
    void'(add_next(groups[3*group+1], 30));
    void'(add_next(groups[3*group+2], 30));
  end
  wait_done();
  peak = back_peak;
  ready_percent = 100;
  foreach (groups[index]) void'(add_next(groups[index], 30));
  wait_done();
  $display("%0d groups, %0d false matches, %0d lookups back at once at most", triples,
           counts[CNT_FLOW_FALSE_MATCHES], peak);
  if (counts[CNT_FLOW_FALSE_MATCHES] < 2 * triples) begin
    fail("a flow of a shared row and fingerprint skipped a false match");
  end
  if (counts[CNT_FLOW_NEW] != 3 * triples) fail("a flow of a group was installed twice");
endtask

task automatic case_notice_race();
  // Release notices of a flow's previous packet landing in every cycle around the next
  // packet's lookup
  notice_delay = 0;
  scan_cycles = 0;
  watch_races = 1;
  for (int gap = 0; gap < 48; gap++) begin
    for (int flow = 0; flow < 4; flow++) void'(add_next(flow, 20));
    repeat (gap) @(posedge clk);
    for (int flow = 0; flow < 4; flow++) void'(add_next(flow, 20));
    wait_done();
  end
  watch_races = 0;
  check_in_flight_zero();
  $display("notice in the lookup's cycle %0d times, a cycle before it %0d times",
           notice_same_cycle, notice_cycle_before);
  if (notice_same_cycle == 0) fail("no release notice met a lookup of its entry");
  if (notice_cycle_before == 0) fail("no release notice met a lookup of its entry a cycle later");
endtask

task automatic case_fill_race();
  int chosen[$];
  // A third packet of an evicted flow reaching the cache around the cycle its fill is taken,
  // with a joined packet ahead of it
  for (int flow = 0; flow < 2048; flow++) void'(add_next(flow, 10));
  wait_done();
  for (int flow = 0; flow < 2048 && chosen.size() < 80; flow++) begin
    if (flow_record(flow) >= 0 && !record_cached(flow_record(flow))) chosen.push_back(flow);
  end
  if (chosen.size() < 80) fail("too few flows left the cache");
  watch_races = 1;
  foreach (chosen[index]) begin
    void'(add_next(chosen[index], 10));
    void'(add_next(chosen[index], 10));
    repeat (40 + index) @(posedge clk);
    void'(add_next(chosen[index], 10));
    wait_done();
  end
  watch_races = 0;
  check_in_flight_zero();
  check_misses_closed();
  $display("lookup of the filled set beside its fill %0d times", fill_beside_lookup);
  if (fill_beside_lookup == 0) fail("no lookup reached the cache beside the fill of its set");
endtask

task automatic case_side_wait();
  int held[4];
  int refused;
  int offered;
  // As set_full, with completions of other flows offered while the fifth lookup retries
  for (int flow = 0; flow <= 1024; flow++) begin
    int number;
    number = add_next(flow, 10, ACTION_PASS, (flow % FLOW_SETS) == 0 && flow < 1024);
    if ((flow % FLOW_SETS) == 0 && flow < 1024) held[flow/FLOW_SETS] = number;
  end
  for (int flow = 2000; flow < 2100; flow++) void'(add_next(flow, 10));
  refused = 0;
  offered = 0;
  repeat (6000) begin
    @(posedge clk);
    if (counts[CNT_FLOW_SET_FULL] != 0 && completion_valid) begin
      offered++;
      if (!completion_ready) refused++;
    end
  end
  if (counts[CNT_FLOW_SET_FULL] == 0) fail("the fifth flow of a set did not wait");
  if (offered == 0) fail("no completion offered while the fifth flow waited");
  if (refused != 0) fail($sformatf("%0d of %0d completions refused while a lookup waited", refused,
                                   offered));
  foreach (held[index]) release_held(held[index]);
  wait_done();
endtask

task automatic case_dram_errors();
  int chosen[$];
  longint writes;
  // Read errors on the records of evicted flows: each restarts as a new flow, with a joined
  // packet behind the miss
  for (int flow = 0; flow < 2048; flow++) void'(add_next(flow, 10));
  wait_done();
  for (int flow = 0; flow < 2048 && chosen.size() < 6; flow++) begin
    if (flow_record(flow) >= 0 && !record_cached(flow_record(flow))) chosen.push_back(flow);
  end
  if (chosen.size() < 6) fail("too few flows left the cache");
  foreach (chosen[index]) begin
    read_error_address = flow_table_base + DRAM_ADDR_W'(flow_record(chosen[index])) * 64;
    read_error_armed = 1;
    flow_of(chosen[index]).read_error = 1;
    void'(add_next(chosen[index], 10));
    void'(add_next(chosen[index], 10));
    wait_done();
    if (read_error_armed) fail("the record of an evicted flow was not read");
    read_error_armed = 0;
  end
  // A write-back answered with an error is counted
  writes = dram_model.writes;
  write_error_armed = 1;
  for (int flow = 3000; flow < 3400; flow++) void'(add_next(flow, 10));
  wait_done();
  if (write_error_armed || dram_model.writes == writes) fail("no write-back after arming");
  expected_counts[CNT_FLOW_WRITE_ERRORS]++;
  // The record written back with the error is stale, so its flow restarts if it comes back
  foreach (flows[flow]) begin
    if (flow_record(flow) == write_error_record && !record_cached(write_error_record)) begin
      flows[flow].stale = 1;
    end
  end
  for (int flow = 0; flow < 2048; flow++) void'(add_next(flow, 10));
  wait_done();
  check_misses_closed();
  $display("%0d read errors and %0d write errors counted", counts[CNT_FLOW_READ_ERRORS],
           counts[CNT_FLOW_WRITE_ERRORS]);
endtask

task automatic case_displace_writeback();
  // As new_flows_full with write responses held back, so that displacements meet records
  // whose write-back is unanswered and pass them by. The write-back slots then set the rate,
  // so the 148.8 Mpps figure, which assumes the 60-cycle DRAM, is not checked here.
  watch_races = 1;
  case_new_flows(FLOW_RECORDS - 100, 0);
  watch_races = 0;
  $display("%0d displacement candidates passed by for an unanswered write-back",
           displace_skipped_busy);
  if (displace_skipped_busy == 0) fail("no displacement met a record with a write-back in flight");
endtask

task automatic case_aging();
  longint writebacks;
  longint writes;
  int cached;
  // Idle entries are written back and freed by the aging sweep within two passes, and the
  // flows carry on from their records
  for (int flow = 0; flow < 600; flow++) void'(add_next(flow, 20));
  wait_done();
  writebacks = counts[CNT_FLOW_WRITEBACKS];
  writes = dram_model.writes;
  stopped = 1;
  repeat (3 * FLOW_SETS * FLOW_WAYS * mgd_flow_pkg::AGE_STEP_CYCLES) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  cached = 0;
  for (int entry = 0; entry < FLOW_SETS * FLOW_WAYS; entry++) cached += int'(dut.u_cache.u_tags.u_flow_tags_chk.valid_q[entry]);
  $display("aging: %0d entries left, %0d freed, %0d written back", cached, counts[CNT_FLOW_AGED],
           counts[CNT_FLOW_WRITEBACKS] - writebacks);
  if (cached != 0) fail($sformatf("%0d idle entries still cached after three passes", cached));
  if (counts[CNT_FLOW_WRITEBACKS] - writebacks < 600) fail("idle dirty entries were not written back");
  if (dram_model.writes - writes < 600) fail("aging write-backs did not reach DRAM");
  for (int flow = 0; flow < 600; flow++) void'(add_next(flow, 20));
  wait_done();
  if (counts[CNT_FLOW_MISSES] < 600) fail("flows freed by aging did not miss");
endtask

// Tiny build, rows and stash full. The new flow shares its rows and
// fingerprint with the idle flow at the displacement pointer, so its first
// packet rejects that record and then takes it over. The second packet
// rejected the same record on its first pass and must find the flow there
// instead of installing it again (FT-26).
task automatic case_rejected_takeover();
  int pointer;
  int victim_row;
  int flow;
  mgd_flow_pkg::index_row_t row;
  logic [FLOW_ROW_ENTRIES-1:0][FLOW_FINGERPRINT_W-1:0] slot_fingerprint;
  logic [FLOW_ROW_ENTRIES-1:0] slot_valid;
  longint installs;
  longint collisions;
  longint false_matches;
  int found;
  for (int number = 0; number < 140; number++) void'(add_next(number, 10));
  wait_done();
  if (counts[CNT_FLOW_COLLISION] == 0) fail("rows and stash did not fill");
  repeat (20) @(posedge clk);
  found = 0;
  for (int round = 0; round < 4; round++) begin
    pointer = int'(dut.u_cache.u_c0.displace_pointer_q);
    // Flows whose row at the pointer holds a valid entry with their fingerprint
    flow = -1;
    for (int candidate = 1000 + 200000 * round; candidate < 1000 + 200000 * (round + 1);
         candidate++) begin
      flow_place_t place;
      place = flow_place(candidate);
      victim_row = pointer >= 8 ? place.right : place.left;
      row = pointer >= 8 ? mgd_flow_pkg::index_row_t'(dut.u_index.g_bank[1].u_bank.mem[victim_row]) :
          mgd_flow_pkg::index_row_t'(dut.u_index.g_bank[0].u_bank.mem[victim_row]);
      if (row[pointer%8].valid && int'(row[pointer%8].fingerprint) == place.fingerprint) begin
        flow = candidate;
        break;
      end
    end
    if (flow < 0) continue;
    found++;
    installs = counts[CNT_FLOW_NEW];
    collisions = counts[CNT_FLOW_COLLISION];
    false_matches = counts[CNT_FLOW_FALSE_MATCHES];
    void'(add_next(flow, 10));
    void'(add_next(flow, 10));
    void'(add_next(flow, 10));
    wait_done();
    if (counts[CNT_FLOW_FALSE_MATCHES] == false_matches) begin
      fail($sformatf("flow %0d met no false match at pointer %0d", flow, pointer));
    end
    if (counts[CNT_FLOW_NEW] - installs != 1 || counts[CNT_FLOW_COLLISION] - collisions != 1) begin
      fail($sformatf("flow %0d: %0d installs and %0d displacements, expected one each", flow,
                     counts[CNT_FLOW_NEW] - installs, counts[CNT_FLOW_COLLISION] - collisions));
    end
    // Its next packet hits
    installs = counts[CNT_FLOW_NEW];
    void'(add_next(flow, 10));
    wait_done();
    if (counts[CNT_FLOW_NEW] != installs) fail($sformatf("flow %0d installed again", flow));
  end
  if (found < 2) fail("too few flows share a fingerprint with the entry at the pointer");
  $display("rejected takeover: %0d flows", found);
endtask

// Equal seeds put the three flows of a group in one row, so the flow's
// own entry comes after two records with its fingerprint, none of them cached. The first packet joins the miss on the first record
// and rejects it at replay, then misses on the second one. The second packet
// follows after a gap, and packets must leave in arrival order (FT-27).
task automatic case_return_order();
  int groups[$];
  int triples;
  longint misses;
  int used_rows[int];
  int used_keys[int];
  int fillers;
  flow_seed[1] = flow_seed[0];
  flow_seed[2] = flow_seed[0];
  repeat (8) @(posedge clk);
  find_false_triples(12, groups);
  triples = groups.size() / 3;
  if (triples < 12) fail("too few flows share a row and a fingerprint");
  for (int group = 0; group < triples; group++) begin
    void'(add_next(groups[3*group], 30));
    wait_done();
    void'(add_next(groups[3*group+1], 30));
    wait_done();
    void'(add_next(groups[3*group+2], 30));
    wait_done();
  end
  // Push every group out of the cache with flows that meet no false match,
  // since with equal seeds a fourth one would pass them untracked
  foreach (groups[index]) begin
    flow_place_t place;
    place = flow_place(groups[index]);
    used_rows[place.left] = 1;
  end
  fillers = 0;
  for (int flow = 3_000_000; fillers < 1400; flow++) begin
    flow_place_t place;
    int key;
    place = flow_place(flow);
    key = place.left * (1 << FLOW_FINGERPRINT_W) + place.fingerprint;
    if (used_rows.exists(place.left) || used_keys.exists(key)) continue;
    used_keys[key] = 1;
    void'(add_next(flow, 10));
    fillers++;
  end
  wait_done();
  misses = counts[CNT_FLOW_MISSES];
  for (int group = 0; group < triples; group++) begin
    void'(add_next(groups[3*group], 30));
    void'(add_next(groups[3*group+2], 30));
    repeat (group * 20) @(posedge clk);
    void'(add_next(groups[3*group+2], 30));
    wait_done();
  end
  if (counts[CNT_FLOW_MISSES] - misses < 2 * triples) fail("the groups' records were still cached");
  foreach (groups[index]) void'(add_next(groups[index], 30));
  wait_done();
  if (counts[CNT_FLOW_NEW] != 3 * triples + fillers) fail("a flow of a group was installed twice");
endtask

// Write-backs that wait for their responses must not hold up new flows: with
// responses up to 1,000 cycles late, more writes are outstanding than the
// tracker has miss entries, and evicted records that are missed again read
// their written-back copy
int writebacks_open;
int writebacks_open_peak;

always @(posedge clk) begin
  writebacks_open <= writebacks_open + int'(dram.awvalid && dram.awready) - int'(dram.bvalid && dram.bready);
  if (writebacks_open > writebacks_open_peak) writebacks_open_peak <= writebacks_open;
end

task automatic case_writeback_pace();
  real rate;
  longint reads;
  for (int flow = 0; flow < FLOW_SETS * FLOW_WAYS; flow++) void'(add_next(flow, 10));
  wait_done();
  writebacks_open_peak = 0;
  reads = dram_model.reads;
  first_send_cycle = -1;
  for (int flow = 0; flow < 2000; flow++) begin
    void'(add_next(FLOW_SETS * FLOW_WAYS + flow, 10));
    if (flow % 8 == 7) void'(add_next(flow / 8, 10));
  end
  wait_done(1_000_000);
  rate = real'(last_out_cycle - first_send_cycle) / 2250.0;
  $display("2,000 new flows over dirty records, 250 missed again: %0.2f cycles per packet, %0d writes outstanding at most, %0d reads",
           rate, writebacks_open_peak, dram_model.reads - reads);
  if (writebacks_open_peak <= FLOW_MISSES) begin
    fail($sformatf("at most %0d write-backs outstanding, no more than the %0d miss entries",
                   writebacks_open_peak, FLOW_MISSES));
  end
  if (dram_model.reads - reads < 200) fail("the evicted flows were not missed again");
endtask

// FLOW_HITS counts a packet that found its record cached without a DRAM read,
// once, and never a packet that joined a miss or was replayed
task automatic case_hit_count();
  longint hits;
  for (int flow = 0; flow < 1400; flow++) void'(add_next(flow, 10));
  wait_done();
  hits = counts[CNT_FLOW_HITS];
  for (int index = 0; index < 3; index++) void'(add_next(0, 100));
  wait_done();
  if (counts[CNT_FLOW_HITS] != hits) begin
    fail($sformatf("a miss and two joins counted %0d hits", counts[CNT_FLOW_HITS] - hits));
  end
  for (int index = 0; index < 3; index++) void'(add_next(0, 100));
  wait_done();
  if (counts[CNT_FLOW_HITS] - hits != 3) begin
    fail($sformatf("three packets on a cached record counted %0d hits", counts[CNT_FLOW_HITS] - hits));
  end
endtask

// Sweep waits: stopped for the watchdog while the sweep walks, then until a
// condition or a limit
task automatic sweep_until_freed(longint frees, int limit, string what);
  longint start;
  start = tb_cycle;
  stopped = 1;
  while (sweep_frees < frees && tb_cycle - start < limit) @(posedge clk);
  repeat (20) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  if (sweep_frees < frees) begin
    fail($sformatf("%s: %0d records freed after %0d cycles, expected %0d", what, sweep_frees,
                   limit, frees));
  end
endtask

// Flows freed by the sweep come back as new flows
task automatic forget_swept();
  foreach (swept_flows[index]) flow_of(swept_flows[index]).exists = 0;
  swept_flows.delete();
endtask

// Idle flows past the timeout lose their entries, counted once each, and
// come back as new flows with no DRAM read (FT-16)
task automatic case_sweep_free();
  longint reads;
  flow_timeout = 2;
  flow_sweep_interval = 1;
  for (int flow = 0; flow < 100; flow++) void'(add_next(flow, 20));
  wait_done();
  stopped = 1;
  repeat (3 * FLOW_SETS * FLOW_WAYS * mgd_flow_pkg::AGE_STEP_CYCLES) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  if (sweep_frees != 0) fail($sformatf("%0d records freed before the timeout", sweep_frees));
  time_offset += 64'd4 << 20;
  sweep_until_freed(100, 400_000, "sweep_free");
  if (counts[CNT_FLOW_SWEEP_FREED] != sweep_frees) begin
    fail($sformatf("FLOW_SWEEP_FREED is %0d, %0d records were freed",
                   counts[CNT_FLOW_SWEEP_FREED], sweep_frees));
  end
  if (swept_flows.size() != 100) fail("a flow was freed twice or not at all");
  forget_swept();
  reads = dram_model.reads;
  for (int flow = 0; flow < 100; flow++) void'(add_next(flow, 20));
  wait_done();
  if (dram_model.reads != reads) fail("a flow freed by the sweep read a record");
  $display("sweep_free: %0d freed, %0d new flows", sweep_frees, counts[CNT_FLOW_NEW]);
endtask

// Tiny build: fourteen rounds of 90 new flows (1,260 flows on 1,024 records),
// each round idle past the timeout before the next, so records come back
// through the pool and no flow is displaced
task automatic case_pool_recycle();
  flow_timeout = 2;
  flow_sweep_interval = 1;
  for (int round = 0; round < 14; round++) begin
    for (int flow = 90 * round; flow < 90 * (round + 1); flow++) begin
      void'(add_next(flow + 5000, 10));
      void'(add_next(flow + 5000, 10));
    end
    wait_done();
    time_offset += 64'd4 << 20;
    sweep_until_freed(longint'(90 * (round + 1)), 100_000, "pool_recycle");
  end
  if (counts[CNT_FLOW_COLLISION] != 0) begin
    fail($sformatf("%0d flows displaced", counts[CNT_FLOW_COLLISION]));
  end
  if (counts[CNT_FLOW_NEW] != 1260) fail($sformatf("%0d new flows", counts[CNT_FLOW_NEW]));
  $display("pool_recycle: %0d freed, %0d stashed, %0d moved out of the stash", sweep_frees,
           counts[CNT_FLOW_STASHED], stash_moves);
endtask

// Tiny build: rows full and flows in the stash. The stash flows stay live
// and the flows of the rows go idle, so freed row entries take the stash
// flows in and the stash drains
task automatic case_stash_drain();
  int stashed;
  int live[int];
  longint start;
  longint news;
  flow_timeout = 2;
  flow_sweep_interval = 0;
  for (int flow = 0; flow < 110; flow++) void'(add_next(flow, 10));
  wait_done();
  stashed = $countones(dut.u_index.stash_valid_q);
  if (stashed < 20) fail($sformatf("only %0d flows in the stash", stashed));
  for (int slot = 0; slot < FLOW_STASH; slot++) begin
    if (dut.u_index.stash_valid_q[slot]) live[live_handle_flow[int'(dut.u_index.stash_q[slot].record)]] = 1;
  end
  time_offset += 64'd4 << 20;
  foreach (live[flow]) begin
    flow_of(flow).expired = 1;
    void'(add_next(flow, 10));
  end
  wait_done();
  flow_sweep_interval = 1;
  start = tb_cycle;
  stopped = 1;
  while (dut.u_index.stash_valid_q != 0 && tb_cycle - start < 200_000) @(posedge clk);
  repeat (3000) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  if (dut.u_index.stash_valid_q != 0) begin
    fail($sformatf("%0d entries left in the stash", $countones(dut.u_index.stash_valid_q)));
  end
  if (stash_moves < longint'(stashed)) begin
    fail($sformatf("%0d moves out of the stash for %0d stashed flows", stash_moves, stashed));
  end
  foreach (swept_flows[index]) begin
    if (live.exists(swept_flows[index])) fail($sformatf("live flow %0d freed", swept_flows[index]));
  end
  forget_swept();
  news = counts[CNT_FLOW_NEW];
  foreach (live[flow]) void'(add_next(flow, 10));
  wait_done();
  if (counts[CNT_FLOW_NEW] != news) fail("a live flow was lost from the index");
  $display("stash_drain: %0d stashed, %0d moved, %0d freed", stashed, stash_moves, sweep_frees);
endtask

// Tiny build, write responses 400 cycles late. Flows go idle past the
// timeout, half of them get a packet at once, and the cache then writes the
// rest back. The sweep must leave a record alone while it is cached, while
// its write-back is unanswered and once a packet has seen it (FT-15)
task automatic case_sweep_race();
  flow_timeout = 2;
  flow_sweep_interval = 1;
  for (int flow = 0; flow < 60; flow++) void'(add_next(flow, 20));
  wait_done();
  time_offset += 64'd4 << 20;
  // Still cached, so they restart in place
  for (int flow = 0; flow < 60; flow += 2) begin
    flow_of(flow).expired = 1;
    void'(add_next(flow, 20));
  end
  wait_done();
  sweep_until_freed(30, 100_000, "sweep_race");
  stopped = 1;
  repeat (5000) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  if (sweep_frees != 30) fail($sformatf("%0d records freed, expected 30", sweep_frees));
  foreach (swept_flows[index]) begin
    if (swept_flows[index] % 2 == 0) fail($sformatf("flow %0d freed after its packet", swept_flows[index]));
  end
  if (sweep_writeback_waits == 0) fail("the sweep never met an unanswered write-back");
  forget_swept();
  for (int flow = 0; flow < 60; flow++) void'(add_next(flow, 20));
  wait_done();
  $display("sweep_race: %0d cycles waiting for write-backs, %0d touched", sweep_writeback_waits,
           sweep_touched);
endtask

// The idle flow G holds the candidate of a packet of flow F (one left row,
// one fingerprint), and F's packet waits in I2 because every way of the
// set of G's record is in flight. The sweep must leave G's entry alone while
// F's packet names it, F goes back as a false match, and G is freed on a
// later pass (FT-25)
task automatic case_sweep_wait();
  int first[$];
  int second[$];
  int g;
  int f;
  int g_record;
  int number;
  int filler[$];
  int held[$];
  longint false_matches;
  longint start;
  bit g_freed;
  flow_timeout = 2;
  flow_sweep_interval = 0;
  find_false_pairs(1, first, second);
  if (first.size() == 0) begin
    fail("no fingerprint pair found");
    return;
  end
  g = first[0];
  f = second[0];
  number = add_next(g, 20);
  wait_done();
  g_record = int'(packets[number].handle);
  for (int flow = 1_000_000; flow < 1_000_000 + 4 * FLOW_SETS + 8; flow++) begin
    filler.push_back(add_next(flow, 10));
  end
  wait_done();
  time_offset += 64'd4 << 20;
  foreach (filler[index]) begin
    flow_of(packets[filler[index]].flow).expired = 1;
    void'(add_next(packets[filler[index]].flow, 10));
  end
  wait_done();
  foreach (filler[index]) begin
    if (held.size() < FLOW_WAYS && int'(packets[filler[index]].handle) % FLOW_SETS == g_record % FLOW_SETS) begin
      held.push_back(add_next(packets[filler[index]].flow, 10, ACTION_PASS, 1));
    end
  end
  repeat (2000) @(posedge clk);
  false_matches = counts[CNT_FLOW_FALSE_MATCHES];
  flow_sweep_interval = 1;
  // Sent before the testbench stops sending for the wait below
  void'(add_next(f, 20));
  repeat (100) @(posedge clk);
  if (counts[CNT_FLOW_SET_FULL] == 0) fail("F's packet did not wait for its set");
  $display("sweep_wait: G %0d record %0d row %0d, F %0d row %0d, set full %0d, false matches %0d",
           g, g_record, flow_place(g).left, f, flow_place(f).left, counts[CNT_FLOW_SET_FULL],
           counts[CNT_FLOW_FALSE_MATCHES] - false_matches);
  start = tb_cycle;
  stopped = 1;
  while (sweep_lock_waits < mgd_flow_pkg::LOCK_WAIT_CYCLES && tb_cycle - start < 300_000) @(posedge clk);
  repeat (100) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  if (sweep_lock_waits == 0) fail("the sweep never met the waiting packet");
  foreach (swept_flows[index]) begin
    if (swept_flows[index] == g) fail("G was freed while a packet named its record");
  end
  foreach (held[index]) release_held(held[index]);
  wait_done();
  if (counts[CNT_FLOW_FALSE_MATCHES] - false_matches != 1) fail("F's packet met no false match");
  start = tb_cycle;
  stopped = 1;
  g_freed = 0;
  while (!g_freed && tb_cycle - start < 300_000) begin
    @(posedge clk);
    foreach (swept_flows[index]) if (swept_flows[index] == g) g_freed = 1;
  end
  stopped = 0;
  last_progress = tb_cycle;
  if (!g_freed) fail("G was not freed on a later pass");
  $display("sweep_wait: %0d cycles with the lock waiting, %0d freed", sweep_lock_waits, sweep_frees);
endtask

// Tiny build: reset while the sweep holds a row lock. The index, stash,
// free list and lock are clear after it, the flows start again as new flows
// with no DRAM read, and the sweep frees them after their timeout
task automatic case_sweep_reset();
  longint start;
  longint reads;
  longint frees;
  flow_timeout = 2;
  flow_sweep_interval = 1;
  for (int flow = 0; flow < 60; flow++) void'(add_next(flow, 10));
  wait_done();
  time_offset += 64'd4 << 20;
  start = tb_cycle;
  stopped = 1;
  while (!dut.u_index.lock_q && tb_cycle - start < 50_000) @(posedge clk);
  stopped = 0;
  if (!dut.u_index.lock_q) fail("the sweep never locked a row");
  apply_reset(5);
  if (dut.u_index.stash_valid_q != 0 || dut.u_index.lock_q || dut.u_index.u_pool.list_valid) begin
    fail("sweep state left after the reset");
  end
  reads = dram_model.reads;
  frees = sweep_frees;
  for (int flow = 0; flow < 60; flow++) void'(add_next(flow, 10));
  wait_done();
  if (dram_model.reads != reads) fail("a record was read after the reset without an install");
  time_offset += 64'd4 << 20;
  sweep_until_freed(frees + 60, 100_000, "sweep_reset");
  $display("sweep_reset: %0d freed after the reset", sweep_frees - frees);
endtask

// A dirty write-back answered with an error leaves the old record in DRAM.
// The flow's next packet misses on it and must start the flow again, with no
// carry and a new sequence, counted in FLOW_STALE_RESTART and not as a read
// error. Half of the flows come back while the write response is still
// outstanding, the other half once it is in. Written back again with OKAY
// responses, every flow then carries on from its record.
function automatic bit write_in_flight(int record);
  foreach (writes_open[id, index]) begin
    if (writes_open[id][index] == record) return 1;
  end
  return 0;
endfunction

function automatic int writes_outstanding();
  int total;
  total = 0;
  foreach (writes_open[id]) total += writes_open[id].size();
  return total;
endfunction

task automatic case_stale_restart();
  localparam int unsigned FLOWS = 40;
  int record;
  int returned_in_flight;
  int next_new;
  longint start;
  longint writebacks;
  // Every way holds a flow, so a new flow evicts the lowest idle way of its set
  for (int flow = 0; flow < FLOW_SETS * FLOW_WAYS; flow++) begin
    repeat ((flow < FLOWS) ? 2 : 1) void'(add_next(flow, 20));
  end
  wait_done();
  next_new = FLOW_SETS * FLOW_WAYS;
  returned_in_flight = 0;
  for (int flow = 0; flow < FLOWS; flow++) begin
    record = flow_record(flow);
    write_error_records[record] = 1;
    void'(add_next(next_new, 10));
    next_new++;
    start = tb_cycle;
    while (write_error_records.exists(record) && tb_cycle - start < 8000) @(posedge clk);
    if (write_error_records.exists(record)) begin
      fail($sformatf("record %0d of flow %0d was not written back", record, flow));
      write_error_records.delete(record);
      continue;
    end
    flow_of(flow).stale = 1;
    expected_counts[CNT_FLOW_WRITE_ERRORS]++;
    if (flow < FLOWS / 2) begin
      returned_in_flight += int'(write_in_flight(record));
      repeat (2) void'(add_next(flow, 20));
    end
  end
  wait_done();
  start = tb_cycle;
  while (writes_outstanding() != 0 && tb_cycle - start < 20000) @(posedge clk);
  if (writes_outstanding() != 0) fail("write responses still outstanding");
  for (int flow = FLOWS / 2; flow < FLOWS; flow++) repeat (2) void'(add_next(flow, 20));
  wait_done();
  $display("stale_restart: %0d restarts, %0d of %0d flows back while their write was out",
           counts[CNT_FLOW_STALE_RESTART], returned_in_flight, FLOWS / 2);
  if (counts[CNT_FLOW_STALE_RESTART] != FLOWS) fail("not every stale record restarted its flow");
  if (counts[CNT_FLOW_READ_ERRORS] != 0) fail("a stale record counted as a read error");
  if (returned_in_flight == 0) fail("no flow came back while its write response was out");
  // Written back again by the aging sweep with OKAY responses, the records are trusted
  writebacks = counts[CNT_FLOW_WRITEBACKS];
  stopped = 1;
  repeat (3 * FLOW_SETS * FLOW_WAYS * mgd_flow_pkg::AGE_STEP_CYCLES) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  if (counts[CNT_FLOW_WRITEBACKS] - writebacks < FLOWS) fail("the aging sweep wrote back too few");
  for (int flow = 0; flow < FLOWS; flow++) begin
    if (record_cached(flow_record(flow))) fail($sformatf("flow %0d still cached", flow));
    void'(add_next(flow, 20));
  end
  wait_done();
  if (counts[CNT_FLOW_STALE_RESTART] != FLOWS) fail("a record answered OKAY restarted its flow");
endtask

// Groups of flows with one row and one fingerprint under equal seeds. The
// first flow of a group is installed and cached, the second installed and
// then pushed out of the cache by fillers of other rows, and any further
// members stay new. No two fillers share a row and a fingerprint.
int shared_fillers[$];

task automatic setup_shared_rows(int wanted, int members, ref int groups[$]);
  int used_rows[int];
  int used_keys[int];
  int fillers;
  int found[$];
  flow_seed[1] = flow_seed[0];
  flow_seed[2] = flow_seed[0];
  repeat (8) @(posedge clk);
  if (members == 2) begin
    int first[$];
    int second[$];
    find_false_pairs(wanted, first, second);
    foreach (first[index]) begin
      found.push_back(first[index]);
      found.push_back(second[index]);
    end
  end else begin
    find_false_triples(wanted, found);
  end
  if (found.size() < members * wanted) fail("too few flows share a row and a fingerprint");
  groups = found;
  for (int group = 0; group < groups.size() / members; group++) begin
    void'(add_next(groups[members*group], 30));
    wait_done();
    void'(add_next(groups[members*group+1], 30));
    wait_done();
  end
  foreach (groups[index]) used_rows[flow_place(groups[index]).left] = 1;
  fillers = 0;
  for (int flow = 3_000_000; fillers < 1400; flow++) begin
    flow_place_t place;
    int key;
    place = flow_place(flow);
    key = place.left * (1 << FLOW_FINGERPRINT_W) + place.fingerprint;
    if (used_rows.exists(place.left) || used_keys.exists(key)) continue;
    used_keys[key] = 1;
    void'(add_next(flow, 10));
    shared_fillers.push_back(flow);
    fillers++;
  end
  wait_done();
  // The first flow of each group comes back into the cache
  for (int group = 0; group < groups.size() / members; group++) begin
    void'(add_next(groups[members*group], 30));
  end
  wait_done();
endtask

// The second flow's first candidate is the first flow's cached record. Its
// first packet false-matches that record, goes back and parks on a miss for
// its own record, and the packets behind it, of both flows, hit the cached
// record and are held, more than eight of them at once.
task automatic case_held_behind_miss();
  int groups[$];
  int pairs;
  int ready_pairs;
  longint installs;
  setup_shared_rows(4, 2, groups);
  void'($value$plusargs("ready_percent=%d", ready_percent));
  pairs = groups.size() / 2;
  installs = counts[CNT_FLOW_NEW];
  ready_pairs = 0;
  back_peak = 0;
  held_seen = 0;
  for (int pair = 0; pair < pairs; pair++) begin
    int other;
    int flow;
    other = groups[2*pair];
    flow = groups[2*pair+1];
    if (!record_cached(flow_record(other)) || record_cached(flow_record(flow))) continue;
    ready_pairs++;
    for (int index = 0; index < 9; index++) void'(add_next(flow, 30));
    for (int index = 0; index < 12; index++) void'(add_next(other, 30));
    wait_done();
  end
  $display("%0d pairs set up, %0d lookups held, %0d back at once at most", ready_pairs, held_seen,
           back_peak);
  if (ready_pairs == 0) fail("no pair with the first record cached and the second not");
  if (back_peak < 9) fail($sformatf("only %0d lookups went back at once", back_peak));
  if (counts[CNT_FLOW_NEW] != installs) fail("a returning flow was installed again");
endtask

// More than eight lookups on their way back, then packets of the returning
// flow and of a new flow of the same rows and fingerprint behind them
task automatic case_return_burst();
  int groups[$];
  int triples;
  int ready_groups;
  longint installs;
  setup_shared_rows(4, 3, groups);
  triples = groups.size() / 3;
  installs = counts[CNT_FLOW_NEW];
  ready_groups = 0;
  back_peak = 0;
  for (int group = 0; group < triples; group++) begin
    int other;
    int flow;
    int fresh;
    other = groups[3*group];
    flow = groups[3*group+1];
    fresh = groups[3*group+2];
    if (!record_cached(flow_record(other)) || record_cached(flow_record(flow))) continue;
    ready_groups++;
    for (int index = 0; index < 10; index++) void'(add_next(flow, 30));
    for (int index = 0; index < 4; index++) begin
      void'(add_next(fresh, 20));
      void'(add_next(flow, 30));
      void'(add_next(other, 30));
    end
    void'(add_next(fresh, 20));
    wait_done();
  end
  $display("%0d groups set up, %0d back at once at most, %0d installs", ready_groups, back_peak,
           counts[CNT_FLOW_NEW] - installs);
  if (ready_groups == 0) fail("no group with the first record cached and the second not");
  if (back_peak < 9) fail($sformatf("only %0d lookups went back at once", back_peak));
  if (counts[CNT_FLOW_NEW] - installs != ready_groups) begin
    fail($sformatf("%0d installs for %0d new flows", counts[CNT_FLOW_NEW] - installs,
                   ready_groups));
  end
endtask

// Index passes of each lookup, one at admission and one at every re-entry,
// kept by packet once it leaves C1
int index_passes[longint];
int packet_passes[int];
longint unrelated_behind_back;
bit watch_passes;
// Trip of a false-matched lookup from C1 round the index and back into C1
longint back_cycle[longint];
longint trip_shortest;

always @(posedge clk) begin
  if (!rst_n) begin
    index_passes.delete();
  end else if (watch_passes) begin
    if (dut.admit) index_passes[longint'(dut.admit_op.desc.id)] = 1;
    if (dut.reentry_take && index_passes.exists(longint'(dut.reentry_op.desc.id))) begin
      index_passes[longint'(dut.reentry_op.desc.id)]++;
    end
    if (dut.u_cache.out_push && index_passes.exists(longint'(dut.u_cache.out_desc.desc.id))) begin
      packet_passes[head_owner[dut.u_cache.out_desc.desc.id.head]] =
          index_passes[longint'(dut.u_cache.out_desc.desc.id)];
      index_passes.delete(longint'(dut.u_cache.out_desc.desc.id));
    end
    if (dut.c1_valid && back_cycle.exists(longint'(dut.c1_op.desc.id))) begin
      if (trip_shortest < 0 || tb_cycle - back_cycle[longint'(dut.c1_op.desc.id)] < trip_shortest) begin
        trip_shortest = tb_cycle - back_cycle[longint'(dut.c1_op.desc.id)];
      end
      back_cycle.delete(longint'(dut.c1_op.desc.id));
    end
    if (dut.rematch_push && dut.c1_mismatch) back_cycle[longint'(dut.c1_op.desc.id)] = tb_cycle;
    // A fill or replay enters C0 while the lookup in C1, of other rows or
    // another fingerprint, goes back
    if (dut.take_replay && dut.rematch_push &&
        {dut.replay_op.left_row, dut.replay_op.right_row, dut.replay_op.fingerprint} !=
        {dut.c1_op.left_row, dut.c1_op.right_row, dut.c1_op.fingerprint}) begin
      unrelated_behind_back++;
    end
  end
end

// Fillers whose records are in DRAM miss, and their fills and replays reach
// C0 while lookups of a shared row and fingerprint are held or false-match
// and go back in front of them. In the first round of a pair the second
// flow's record is evicted, in the next two it is cached, and descriptors
// come every other cycle so that the lookups going back last until the
// fillers' records arrive. A lookup is held only behind an older lookup of
// its own rows and fingerprint, so every packet of a filler passes the index
// once.
task automatic case_replay_unrelated();
  int groups[$];
  int unrelated[$];
  int watched[$];
  int ready_pairs;
  int extra;
  setup_shared_rows(4, 2, groups);
  foreach (shared_fillers[index]) begin
    if (!record_cached(flow_record(shared_fillers[index]))) begin
      unrelated.push_back(shared_fillers[index]);
    end
  end
  ready_pairs = 0;
  packet_passes.delete();
  unrelated_behind_back = 0;
  trip_shortest = -1;
  watch_passes = 1;
  for (int pair = 0; pair < groups.size() / 2; pair++) begin
    int other;
    int flow;
    other = groups[2*pair];
    flow = groups[2*pair+1];
    if (!record_cached(flow_record(other)) || record_cached(flow_record(flow))) continue;
    ready_pairs++;

    // Second flow evicted
    void'(add_next(flow, 30));
    for (int index = 0; index < 8; index++) begin
      void'(add_next(flow, 30));
      void'(add_next(other, 30));
    end
    for (int index = 0; index < 8 && unrelated.size() > 0; index++) begin
      int filler;
      filler = unrelated.pop_front();
      for (int count = 0; count < 3; count++) watched.push_back(add_next(filler, 30));
      void'(add_next(flow, 30));
      void'(add_next(other, 30));
    end
    wait_done();

    // Second flow cached
    for (int round = 0; round < 2; round++) begin
      desc_percent = 50;
      for (int index = 0; index < 3 && unrelated.size() > 0; index++) begin
        int filler;
        filler = unrelated.pop_front();
        for (int count = 0; count < 4; count++) watched.push_back(add_next(filler, 30));
      end
      for (int index = 0; index < 24; index++) begin
        void'(add_next(flow, 30));
        void'(add_next(other, 30));
      end
      wait_done();
      desc_percent = 100;
    end
  end
  watch_passes = 0;

  extra = 0;
  foreach (watched[index]) begin
    if (!packet_passes.exists(watched[index])) begin
      fail($sformatf("packet %0d of filler flow %0d left no pass count", watched[index],
                     packets[watched[index]].flow));
    end else if (packet_passes[watched[index]] != 1) begin
      extra++;
      fail($sformatf("packet %0d of filler flow %0d passed the index %0d times, expected once",
                     watched[index], packets[watched[index]].flow,
                     packet_passes[watched[index]]));
    end
  end
  $display("%0d pairs set up, %0d filler packets, %0d fills or replays behind an unrelated lookup going back, %0d with an extra pass, shortest trip round the index %0d cycles",
           ready_pairs, watched.size(), unrelated_behind_back, extra, trip_shortest);
  if (ready_pairs == 0) fail("no pair with the first record cached and the second not");
  if (watched.size() < 96) fail($sformatf("only %0d filler packets", watched.size()));
  if (unrelated_behind_back < 8) begin
    fail($sformatf("%0d fills or replays followed an unrelated lookup going back, the case needs 8",
                   unrelated_behind_back));
  end
endtask

// Equal seeds and 24 groups of four IPv4 TCP flows of one row and
// fingerprint, six rounds of one 4-byte segment of every flow in a shuffled
// order, back to back. False matches keep lookups of the low slots going back,
// and every waiting lookup must still be offered within the checker's bound.
// The largest wait is read from the checker's own count of every slot.
int pick_wait_peak;
int pick_wait_peak_slot;
bit watch_pick_waits;

always @(posedge clk) begin
  if (watch_pick_waits) begin
    for (int slot = 0; slot < mgd_flow_pkg::RETURN_SLOTS; slot++) begin
      if (int'(dut.u_returns.u_flow_returns_chk.pick_wait[slot]) > pick_wait_peak) begin
        pick_wait_peak <= int'(dut.u_returns.u_flow_returns_chk.pick_wait[slot]);
        pick_wait_peak_slot <= slot;
      end
    end
  end
end

task automatic case_pick_fair();
  int first_seen[int];
  int members[int][$];
  int flows[$];
  int groups;
  longint false_matches;
  flow_seed[1] = flow_seed[0];
  flow_seed[2] = flow_seed[0];
  repeat (8) @(posedge clk);

  // Groups of four
  groups = 0;
  for (int flow = 0; flow < 400000 && groups < 24; flow++) begin
    flow_place_t place;
    int key;
    if (!flow_is_tcp(flow) || flow % 5 == 4) continue;
    place = flow_place(flow);
    key = place.left * (1 << FLOW_FINGERPRINT_W) + place.fingerprint;
    if (members.exists(key) && members[key].size() == 4) continue;
    members[key].push_back(flow);
    if (members[key].size() == 4) begin
      foreach (members[key][index]) flows.push_back(members[key][index]);
      groups++;
    end
  end
  if (groups < 24) fail($sformatf("only %0d groups of four flows share a row and a fingerprint",
                                  groups));

  false_matches = counts[CNT_FLOW_FALSE_MATCHES];
  back_peak = 0;
  held_seen = 0;
  pick_wait_peak = 0;
  watch_pick_waits = 1;
  first_send_cycle = -1;
  for (int round = 0; round < 6; round++) begin
    for (int index = flows.size() - 1; index > 0; index--) begin
      int other;
      int flow;
      other = $urandom_range(index);
      flow = flows[index];
      flows[index] = flows[other];
      flows[other] = flow;
    end
    foreach (flows[index]) void'(add_next(flows[index], 4));
  end
  wait_done();
  watch_pick_waits = 0;

  $display("%0d groups, %0d false matches, %0d lookups held, %0d back at once at most, longest pick wait %0d cycles (slot %0d), bound %0d",
           groups, counts[CNT_FLOW_FALSE_MATCHES] - false_matches, held_seen, back_peak,
           pick_wait_peak, pick_wait_peak_slot, 2 * mgd_flow_pkg::RETURN_SLOTS);
  $display("%0d packets in %0d cycles from the first in to the last out, %.2f cycles a packet",
           flows.size() * 6, last_out_cycle - first_send_cycle,
           real'(last_out_cycle - first_send_cycle) / real'(flows.size() * 6));
  if (counts[CNT_FLOW_FALSE_MATCHES] - false_matches < 96) fail("too few false matches");
  if (back_peak < 9) fail($sformatf("only %0d lookups went back at once", back_peak));
  if (pick_wait_peak >= 2 * mgd_flow_pkg::RETURN_SLOTS) begin
    fail($sformatf("a lookup in slot %0d waited %0d cycles to be offered, the bound is %0d",
                   pick_wait_peak_slot, pick_wait_peak, 2 * mgd_flow_pkg::RETURN_SLOTS));
  end
endtask

// Every return slot taken at once. Two packets of each of 32 flows whose
// records are in DRAM miss and join while reads take 3,000 cycles, so 64
// lookups are parked, and eight more wait for a slot.
int slots_peak;
bit watch_slots;

always @(posedge clk) begin
  if (watch_slots && $countones(dut.u_returns.used_q) > slots_peak) begin
    slots_peak <= $countones(dut.u_returns.used_q);
  end
end

task automatic case_slots_full();
  int chosen[$];
  bit set_taken[int];
  for (int flow = 0; flow < 1400; flow++) void'(add_next(flow, 18));
  wait_done();
  for (int flow = 0; flow < 1400 && chosen.size() < FLOW_MISSES; flow++) begin
    int record;
    record = flow_record(flow);
    if (record_cached(record) || set_taken.exists(record % FLOW_SETS)) continue;
    set_taken[record % FLOW_SETS] = 1;
    chosen.push_back(flow);
  end
  if (chosen.size() < FLOW_MISSES) fail($sformatf("only %0d flows left the cache", chosen.size()));
  dram_model.read_latency = 3000;
  slots_peak = 0;
  watch_slots = 1;
  foreach (chosen[index]) begin
    void'(add_next(chosen[index], 18));
    void'(add_next(chosen[index], 18));
  end
  for (int index = 0; index < 8; index++) void'(add_next(chosen[index], 18));
  wait_done();
  watch_slots = 0;
  dram_model.read_latency = 60;
  $display("%0d return slots taken at the peak", slots_peak);
  if (slots_peak != mgd_flow_pkg::RETURN_SLOTS) begin
    fail($sformatf("%0d lookups in flight at the peak, the return slots hold %0d", slots_peak,
                   mgd_flow_pkg::RETURN_SLOTS));
  end
endtask

// Established flows whose records are all in DRAM, looked up in random order
// as fast as the tracker takes minimum-size packets, so nearly every lookup
// misses. With the DRAM model at 60 cycles the tracker must keep one packet
// every 2.69 cycles (148.8 Mpps), which needs 23 misses in flight.
int misses_open_peak;
bit watch_misses;

always @(posedge clk) begin
  if (watch_misses && int'(dut.misses_open) > misses_open_peak) begin
    misses_open_peak <= int'(dut.misses_open);
  end
end

task automatic case_miss_rate(int flows, int count);
  longint misses;
  longint joins;
  int cached;
  real rate;
  for (int flow = 0; flow < flows; flow++) void'(add_next(flow, 18));
  wait_done(1_000_000);
  // Two passes of the aging sweep write back and free every entry
  stopped = 1;
  repeat (2 * mgd_flow_pkg::AGE_STEP_CYCLES * FLOW_SETS * FLOW_WAYS + 2000) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  cached = $countones(dut.u_cache.u_tags.u_flow_tags_chk.valid_q);
  if (cached != 0) fail($sformatf("%0d entries still cached before the random lookups", cached));
  misses = counts[CNT_FLOW_MISSES];
  joins = counts[CNT_FLOW_JOINS];
  first_send_cycle = -1;
  misses_open_peak = 0;
  watch_misses = 1;
  for (int index = 0; index < count; index++) void'(add_next($urandom_range(flows - 1), 18));
  wait_done(1_000_000);
  watch_misses = 0;
  rate = real'(last_out_cycle - first_send_cycle) / real'(count);
  misses = counts[CNT_FLOW_MISSES] - misses;
  joins = counts[CNT_FLOW_JOINS] - joins;
  $display("%0d lookups over %0d flows in DRAM: %0.2f cycles per packet, %0d misses, %0d joins, %0d misses in flight at the peak",
           count, flows, rate, misses, joins, misses_open_peak);
  if (misses < longint'(count) * 3 / 4) fail("most lookups did not miss");
  if (rate > 2.69) fail($sformatf("%0.2f cycles per packet, 148.8 Mpps needs 2.69", rate));
  if (misses_open_peak < 23) fail($sformatf("%0d misses in flight at the peak, 148.8 Mpps needs 23",
                                            misses_open_peak));
endtask

// Flow F is cached with a packet in scan whose verdict is drop-flow, and its
// first candidate is flow X's record, idle and no longer cached, with F's
// fingerprint. Past the overload threshold F's next packet must read X's
// record, go back and find its own, so it leaves behind the packet in scan
// and is dropped by the flag, fail-open and fail-closed alike.
task automatic case_overload_candidate();
  int first[$];
  int second[$];
  int held[$];
  int used_rows[int];
  int used_keys[int];
  int fillers;
  longint limit;
  find_false_pairs(2, first, second);
  if (first.size() < 2) fail("too few fingerprint pairs found");
  foreach (first[index]) begin
    flow_place_t place;
    void'(add_next(first[index], 30));
    wait_done();
    void'(add_next(second[index], 30));
    wait_done();
    place = flow_place(first[index]);
    used_rows[place.left] = 1;
    place = flow_place(second[index]);
    used_rows[place.left] = 1;
    used_rows[place.right] = 1;
  end
  foreach (second[index]) held.push_back(add_next(second[index], 30, ACTION_DROP_FLOW, 1));
  // Fillers that meet no false match push the first flows out of the cache
  fillers = 0;
  for (int flow = 3_000_000; fillers < 1400; flow++) begin
    flow_place_t place;
    int key;
    place = flow_place(flow);
    key = place.left * (1 << FLOW_FINGERPRINT_W) + place.fingerprint;
    if (used_rows.exists(place.left) || used_rows.exists(place.right) || used_keys.exists(key)) begin
      continue;
    end
    used_keys[key] = 1;
    void'(add_next(flow, 10));
    fillers++;
  end
  limit = tb_cycle + 400_000;
  while ((send_queue.size() > 0 || finished < sent - held.size()) && tb_cycle < limit) begin
    @(posedge clk);
  end
  foreach (first[index]) begin
    if (record_cached(flow_record(first[index]))) fail("the first flow of a pair is still cached");
    if (!record_cached(flow_record(second[index]))) fail("a flow with a packet in scan left the cache");
  end
  for (int index = 0; index < 2; index++) begin
    overload_active <= 1'b1;
    fail_closed <= 1'(index);
    repeat (2) @(posedge clk);
    void'(add_next(second[index], 30));
    void'(add_next(second[index], 30));
    repeat (400) @(posedge clk);
    release_held(held[index]);
    limit = tb_cycle + 100_000;
    while ((send_queue.size() > 0 || finished < sent - (1 - index)) && tb_cycle < limit) begin
      @(posedge clk);
    end
    overload_active <= 1'b0;
    fail_closed <= 1'b0;
    repeat (2) @(posedge clk);
  end
  wait_done();
  if (counts[CNT_FLOW_OVERLOAD_FORWARD] != 0 || counts[CNT_FLOW_OVERLOAD_DROP] != 0) begin
    fail("a packet of a cached flow took the overload policy");
  end
endtask

// Allocations and release notices of the same way number in different sets
// in one cycle, over a long random run with notices as early as the side
// path allows and the victim assertion on
int way_race_seen;

always @(posedge clk) begin
  if (watch_races && dut.u_cache.c0_allocate && dut.u_cache.notice_dec &&
      dut.u_cache.notice_entry[1:0] == dut.u_cache.c0_victim_entry[1:0] &&
      dut.u_cache.notice_entry[mgd_flow_pkg::ENTRY_W-1:2] !=
      dut.u_cache.c0_victim_entry[mgd_flow_pkg::ENTRY_W-1:2]) begin
    way_race_seen++;
  end
end

task automatic case_way_race();
  notice_delay = 0;
  scan_cycles = 2;
  watch_races = 1;
  case_random(3000, 150000, 0);
  watch_races = 0;
  check_in_flight_zero();
  check_misses_closed();
  $display("allocation beside a notice of the same way in another set %0d times", way_race_seen);
  if (way_race_seen < 100) fail("too few allocations met a notice of their way number");
endtask

// Every packet released but the waiting ones, within a limit
task automatic wait_left(int waiting, int limit, string what);
  longint start;
  start = tb_cycle;
  while ((send_queue.size() > 0 || finished < sent - waiting) && tb_cycle - start < limit) begin
    @(posedge clk);
  end
  if (send_queue.size() > 0 || finished < sent - waiting) begin
    fail($sformatf("%s: %0d of %0d packets released, %0d more expected", what, finished, sent,
                   sent - waiting - finished));
  end
endtask

// DRAM answers held with every miss open, and the buffer past its threshold
// with fail_closed set meanwhile. The parked lookups and the packets joined
// to them leave tracked once DRAM answers, with the overload still on in the
// first round and over in the second. Every other lookup leaves once.
task automatic case_stall_shed();
  int evicted[$];
  int parked[$];
  int joined;
  longint misses;
  longint joins;
  for (int flow = 0; flow < 2048; flow++) void'(add_next(flow, 10));
  wait_done();
  for (int flow = 0; flow < 2048; flow++) begin
    if (flow_record(flow) >= 0 && !record_cached(flow_record(flow))) evicted.push_back(flow);
  end
  if (evicted.size() < 2 * (FLOW_MISSES + 8)) fail("too few flows left the cache");
  fail_closed <= 1'b1;
  for (int round = 0; round < 2; round++) begin
    misses = counts[CNT_FLOW_MISSES];
    joins = counts[CNT_FLOW_JOINS];
    dram_model.stall_from = tb_cycle;
    dram_model.stall_cycles = 12_000;

    // Every miss open, half of them with a packet joined
    parked.delete();
    joined = 0;
    for (int index = 0; index < FLOW_MISSES; index++) begin
      parked.push_back(evicted.pop_front());
      void'(add_next(parked[index], 10));
      if (index % 2 == 0) begin
        void'(add_next(parked[index], 10));
        joined++;
      end
    end
    // Lookups that wait in front of the cache for a miss entry, shed once
    // the overload begins
    for (int index = 0; index < 8; index++) void'(add_shed(evicted.pop_front(), 1, 1));
    while ((send_queue.size() > 0 || dut.misses_open != FLOW_MISSES) &&
           tb_cycle - dram_model.stall_from < 2000) begin
      @(posedge clk);
    end
    if (dut.misses_open != FLOW_MISSES) fail($sformatf("%0d misses open", dut.misses_open));
    overload_active <= 1'b1;
    repeat (2) @(posedge clk);

    // New flows shed, cached flows hit, and one more packet joins some of
    // the open misses
    for (int flow = 6000 + 100 * round; flow < 6016 + 100 * round; flow++) begin
      void'(add_shed(flow, 1, 1));
    end
    void'(add_shed(6050 + 100 * round, 0, 1));
    for (int flow = 1800; flow < 2048; flow++) begin
      if (flow_record(flow) >= 0 && record_cached(flow_record(flow))) void'(add_next(flow, 10));
    end
    for (int index = 1; index < FLOW_MISSES; index += 4) begin
      void'(add_next(parked[index], 10));
      joined++;
    end
    wait_left(FLOW_MISSES + joined, 6000, "before DRAM answers");
    if (tb_cycle >= dram_model.stall_from + dram_model.stall_cycles) begin
      fail("DRAM answered before the shed lookups had left");
    end
    if (round == 1) overload_active <= 1'b0;
    wait_left(0, 40_000, "after DRAM answers");
    overload_active <= 1'b0;
    repeat (20) @(posedge clk);
    if (counts[CNT_FLOW_MISSES] - misses != FLOW_MISSES ||
        counts[CNT_FLOW_JOINS] - joins != joined) begin
      fail($sformatf("round %0d: %0d misses and %0d joins, expected %0d and %0d", round,
                     counts[CNT_FLOW_MISSES] - misses, counts[CNT_FLOW_JOINS] - joins,
                     FLOW_MISSES, joined));
    end
    check_misses_closed();
    if (dut.u_returns.used_q != '0) fail("a return slot is held after every packet left");
  end
  fail_closed <= 1'b0;
  check_counter(CNT_FLOW_OVERLOAD_FORWARD, "FLOW_OVERLOAD_FORWARD");
  check_counter(CNT_FLOW_OVERLOAD_DROP, "FLOW_OVERLOAD_DROP");
endtask

// Every way of set 0 is owned by a packet in flight, so the install of a new
// flow on set 0 waits at the head of I2. The table sweep locks the row of an
// idle entry and waits to commit behind that install, and a lookup of the
// locked row is held in I1 meanwhile. Once the packets of set 0 are released,
// the install, the commit and the held lookup must all go through within
// SWEEP_LOCK_BOUND cycles.
localparam int SWEEP_LOCK_HOLD = 3000;
localparam int SWEEP_LOCK_BOUND = 1000;

task automatic case_sweep_lock_install();
  int held[4];
  int waiting;
  int locked_row;
  bit locked_right;
  int row_flow;
  int row_packet;
  int held_cycles;
  longint frees_before;
  longint start;
  longint released;
  longint committed;
  longint left_i1;
  flow_timeout = 2;
  flow_sweep_interval = 0;

  // Records 0 to 1,023, four to a set, with the packets of set 0 held
  for (int flow = 0; flow < 1024; flow++) begin
    int number;
    number = add_next(flow, 10, ACTION_PASS, (flow % FLOW_SETS) == 0);
    if ((flow % FLOW_SETS) == 0) held[flow/FLOW_SETS] = number;
  end
  start = tb_cycle;
  while ((send_queue.size() > 0 || finished < sent - 4) && tb_cycle - start < 100_000) begin
    @(posedge clk);
  end
  stopped = 1;
  repeat (3 * FLOW_SETS * FLOW_WAYS * mgd_flow_pkg::AGE_STEP_CYCLES) @(posedge clk);
  stopped = 0;
  last_progress = tb_cycle;
  if (finished != sent - 4) fail($sformatf("%0d of %0d packets out", finished, sent));

  // Every flow idle past the timeout, then the fifth record of set 0
  time_offset += 64'd4 << 20;
  waiting = add_next(5000, 10);
  repeat (200) @(posedge clk);
  if (counts[CNT_FLOW_SET_FULL] == 0) fail("the new flow of set 0 did not wait for a way");
  if (packets[waiting].step != STEP_OUT) fail("the new flow of set 0 left with every way owned");

  // The sweep locks a row and waits behind the install
  frees_before = sweep_frees;
  flow_sweep_interval = 1;
  start = tb_cycle;
  stopped = 1;
  while (!(dut.u_index.lock_q && dut.u_index.free_state_q == 2'd3) &&
         tb_cycle - start < 100_000) begin
    @(posedge clk);
  end
  if (!dut.u_index.lock_q) begin
    fail("the sweep never locked a row");
    return;
  end
  locked_row = int'(dut.u_index.sweep_row);
  locked_right = dut.u_index.sweep_right;

  // A new flow of the locked row, which must wait in I1
  row_flow = -1;
  for (int flow = 6000; flow < 200_000 && row_flow < 0; flow++) begin
    flow_place_t place;
    place = flow_place(flow);
    if ((locked_right ? place.right : place.left) == locked_row) row_flow = flow;
  end
  if (row_flow < 0) begin
    fail("no flow found on the locked row");
    return;
  end
  stopped = 0;
  row_packet = add_next(row_flow, 10);
  held_cycles = 0;
  repeat (SWEEP_LOCK_HOLD) begin
    @(posedge clk);
    if (dut.u_index.lock_q && dut.u_index.i1_valid_q && dut.u_index.i1_hold) held_cycles++;
  end
  last_progress = tb_cycle;
  if (held_cycles < SWEEP_LOCK_HOLD / 2) begin
    fail($sformatf("the lookup of the locked row was held in I1 for %0d cycles only",
                   held_cycles));
  end
  if (sweep_frees != frees_before) fail("the sweep committed past the waiting install");
  if (packets[waiting].step != STEP_OUT || packets[row_packet].step != STEP_OUT) begin
    fail("a lookup left while every way of set 0 was owned");
  end

  // Release set 0 and bound the rest
  released = tb_cycle;
  foreach (held[index]) release_held(held[index]);
  committed = -1;
  left_i1 = -1;
  while ((committed < 0 || left_i1 < 0 || packets[waiting].step == STEP_OUT) &&
         tb_cycle - released < SWEEP_LOCK_BOUND) begin
    @(posedge clk);
    if (committed < 0 && sweep_frees != frees_before) committed = tb_cycle - released;
    if (left_i1 < 0 && packets[row_packet].step != STEP_OUT) left_i1 = tb_cycle - released;
  end
  if (committed < 0 || left_i1 < 0 || packets[waiting].step == STEP_OUT) begin
    fail($sformatf("not resolved %0d cycles after the release: commit %0d, held lookup out %0d",
                   SWEEP_LOCK_BOUND, committed, left_i1));
  end
  flow_sweep_interval = 0;
  wait_done();
  $display("sweep_lock_install: row %0d of bank %0d locked, lookup held %0d cycles, %s",
           locked_row, locked_right, held_cycles,
           $sformatf("commit %0d and held lookup out %0d cycles after the release", committed,
                     left_i1));
endtask

task automatic run_case(string name);
  desc_percent = 100;
  ready_percent = 100;
  case (name)
    "basic": case_basic();
    "new_pair": case_new_pair();
    "joined_miss": case_joined_miss();
    "set_full": case_set_full();
    "evict_remiss": case_evict_remiss();
    "drop_flow": case_drop_flow();
    "dropped_range": case_dropped_range();
    "dropped_resend": case_dropped_resend();
    "mac_error": begin
      case_mac_error();
      case_mac_error_unscanned();
    end
    "reset_dram": case_reset_dram();
    "reset_pending": case_reset_pending();
    "overload": case_overload();
    "new_flows": case_new_flows(0);
    "new_flows_full": case_new_flows(FLOW_RECORDS - 100);
    "timeout": case_timeout();
    "tcp_cases": case_tcp_cases();
    "stash": case_stash();
    "displace_busy": case_displace_busy();
    "drain_backlog": case_drain_backlog();
    "empty_rows": case_empty_rows();
    "row_pair": case_row_pair();
    "false_match": case_false_match();
    "reject_limit": case_reject_limit();
    "rejected_takeover": case_rejected_takeover();
    "return_order": case_return_order();
    "rematch_fill": case_rematch_fill();
    "held_behind_miss": case_held_behind_miss();
    "return_burst": case_return_burst();
    "replay_unrelated": case_replay_unrelated();
    "slots_full": case_slots_full();
    "pick_fair": case_pick_fair();
    "notice_race": case_notice_race();
    "fill_race": case_fill_race();
    "side_wait": case_side_wait();
    "dram_errors": case_dram_errors();
    "stale_restart": case_stale_restart();
    "displace_writeback": case_displace_writeback();
    "writeback_pace": case_writeback_pace();
    "hit_count": case_hit_count();
    "aging": case_aging();
    "random_aging": case_random_aging();
    "sweep_free": case_sweep_free();
    "pool_recycle": case_pool_recycle();
    "stash_drain": case_stash_drain();
    "sweep_race": case_sweep_race();
    "sweep_wait": case_sweep_wait();
    "sweep_lock_install": case_sweep_lock_install();
    "sweep_reset": case_sweep_reset();
    "miss_rate": begin
      int flows = 7000;
      int count = 8192;
      void'($value$plusargs("flows=%d", flows));
      void'($value$plusargs("count=%d", count));
      case_miss_rate(flows, count);
    end
    "overload_candidate": case_overload_candidate();
    "stall_shed": case_stall_shed();
    "way_race": begin
      ready_percent = 90;
      case_way_race();
    end
    "random": begin
      desc_percent = 70;
      ready_percent = 80;
      case_random(2000, 4000, 1);
    end
    "random_small": begin
      desc_percent = 90;
      ready_percent = 70;
      case_random(40, 3000, 1);
    end
    default: fail({"unknown test ", name});
  endcase
endtask
