// MAC source and sink models

class tb_scoreboard;
  string name;
  tb_packet ingress[$];
  bit expect_egress[$];
  bit [3:0] expect_tuser[$];
  int flow_of[$];
  string drop_reason[$];
  bit matched[$];
  bit excused[$];
  int flow_last[int];
  int by_hash[int unsigned][$];
  longint unsigned expected_counter[int];
  longint unsigned expected_low[int];
  longint unsigned expected_high[int];
  string expected_alert[int];
  bit flows_ordered = 1;
  bit digest_checked;

  // Scan verdicts of the packets the reference model scans: action, deciding statistics
  // group (-1 for none) and qualifying events past the record
  int verdict_action[int];
  int verdict_group[int];
  int verdict_unrecorded[int];

  // Counters whose sum alone is fixed, where the specification allows either outcome
  longint unsigned sum_value[$];
  int sum_first[$];
  int sum_second[$];

  // Overload accounting: a packet with a verdict may instead take the overload policy,
  // leaving unscanned (status 2) or, with may_drop, not at all
  bit account_policy;
  bit policy_may_drop;
  bit unscanned[int];
  int policy_drops;

  int matched_frames;
  int order_errors;
  int unknown_frames;
  int tuser_errors;
  int missing;
  int print_limit = 20;
  tb_stats latency;
  tb_stats latency_target_sizes;
  tb_stats latency_from_wire;
  longint frame_latency[int];

  // The latency target covers packets up to 1,518 bytes with the FCS
  localparam int unsigned TARGET_FRAME_BYTES = 1514;

  function new(string name);
    this.name = name;
    latency = new({name, " latency, last byte in to first byte out"});
    latency_target_sizes = new({name, " latency of frames up to 1,514 bytes"});
    latency_from_wire = new({name, " latency of frames up to 1,514 bytes from their last byte on the wire"});
  endfunction

  local function void note(string text);
    if (print_limit > 0) begin
      $display("%s: %s", name, text);
      print_limit--;
    end
  endfunction

  function void set_ingress(tb_packet frames[$]);
    ingress = frames;
    expect_egress = '{};
    expect_tuser = '{};
    flow_of = '{};
    drop_reason = '{};
    matched = '{};
    excused = '{};
    foreach (frames[i]) begin
      expect_egress.push_back(0);
      expect_tuser.push_back('0);
      flow_of.push_back(i);
      drop_reason.push_back("");
      matched.push_back(0);
      excused.push_back(0);
    end
    flow_last.delete();
    by_hash.delete();
    expected_counter.delete();
    expected_low.delete();
    expected_high.delete();
    expected_alert.delete();
    verdict_action.delete();
    verdict_group.delete();
    verdict_unrecorded.delete();
    sum_value.delete();
    sum_first.delete();
    sum_second.delete();
    unscanned.delete();
    policy_drops = 0;
  endfunction

  // A frame beyond the pcap, such as a probe sent after a reset
  function int add_ingress(tb_packet packet);
    packet.index = ingress.size();
    ingress.push_back(packet);
    expect_egress.push_back(0);
    expect_tuser.push_back('0);
    flow_of.push_back(packet.index);
    drop_reason.push_back("");
    matched.push_back(0);
    excused.push_back(0);
    return packet.index;
  endfunction

  function void expect_frame(int index, int flow, bit [3:0] tuser);
    expect_egress[index] = 1;
    expect_tuser[index] = tuser;
    flow_of[index] = flow;
    by_hash[ingress[index].hash()].push_back(index);
  endfunction

  function void expect_drop(int index, string reason);
    drop_reason[index] = reason;
  endfunction

  // Every frame forwarded scanned and clean, ordered within its port or not at all
  function void expect_all_forwarded(bit port_is_flow);
    foreach (ingress[i])
    expect_frame(i, port_is_flow ? int'(ingress[i].port) : i, {2'b00, ingress[i].port});
  endfunction

  // Expectation file written by the reference model
  // The reference model's digest of the pcap, so a fault in either reader shows
  function void check_digest(string path, int count, int unsigned digest);
    int unsigned value = 32'h811c9dc5;
    foreach (ingress[i]) value = (value ^ ingress[i].hash()) * 32'h01000193;
    if (count != ingress.size() || value != digest)
      $fatal(
          1,
          "%s: pcap read as %0d frames with digest %08x, the reference model has %0d and %08x",
          path,
          ingress.size(),
          value,
          count,
          digest
      );
    digest_checked = 1;
  endfunction

  function void load_expectations(string path, bit digest_only = 0);
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open expectation file %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      string kind, word;
      int index, flow;
      int unsigned tuser;
      longint unsigned value;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "egress") begin
        if ($sscanf(line, "%s %d %d %h", kind, index, flow, tuser) != 4)
          $fatal(1, "%s: bad line '%s'", path, line);
        if (index < 0 || index >= ingress.size())
          $fatal(1, "%s: frame %0d out of range", path, index);
        expect_frame(index, flow, 4'(tuser));
      end else if (kind == "drop") begin
        if ($sscanf(line, "%s %d %d %s", kind, index, flow, word) != 4)
          $fatal(1, "%s: bad line '%s'", path, line);
        if (index < 0 || index >= ingress.size())
          $fatal(1, "%s: frame %0d out of range", path, index);
        expect_drop(index, word);
        flow_of[index] = flow;
      end else if (kind == "verdict") begin
        int action, group, unrecorded;
        if ($sscanf(line, "%s %d %d %d %d", kind, index, action, group, unrecorded) != 5)
          $fatal(1, "%s: bad line '%s'", path, line);
        if (index < 0 || index >= ingress.size())
          $fatal(1, "%s: frame %0d out of range", path, index);
        verdict_action[index] = action;
        verdict_group[index] = group;
        verdict_unrecorded[index] = unrecorded;
      end else if (kind == "counter_sum") begin
        int first, second;
        if ($sscanf(line, "%s %d %d %d", kind, value, first, second) != 4)
          $fatal(1, "%s: bad line '%s'", path, line);
        sum_value.push_back(value);
        sum_first.push_back(first);
        sum_second.push_back(second);
      end else if (kind == "counter") begin
        if ($sscanf(line, "%s %d %d", kind, index, value) != 3)
          $fatal(1, "%s: bad line '%s'", path, line);
        expected_counter[index] = value;
      end else if (kind == "counter_range") begin
        longint unsigned high;
        if ($sscanf(line, "%s %d %d %d", kind, index, value, high) != 4)
          $fatal(1, "%s: bad line '%s'", path, line);
        expected_low[index]  = value;
        expected_high[index] = high;
      end else if (kind == "alert") begin
        if ($sscanf(line, "%s %d %s", kind, index, word) != 3)
          $fatal(1, "%s: bad line '%s'", path, line);
        expected_alert[index] = word;
      end else if (kind == "digest") begin
        int unsigned digest;
        if ($sscanf(line, "%s %d %h", kind, index, digest) != 3)
          $fatal(1, "%s: bad line '%s'", path, line);
        check_digest(path, index, digest);
      end else if (digest_only) begin
        continue;
      end else if (kind == "tracking") begin
        if ($sscanf(line, "%s %d", kind, index) != 2) $fatal(1, "%s: bad line '%s'", path, line);
        flows_ordered = index != 0;
      end else if (kind != "case" && kind != "pcap") begin
        $fatal(1, "%s: unknown record '%s'", path, kind);
      end
    end
    $fclose(fd);
    if (!digest_checked) $fatal(1, "%s has no digest of its pcap", path);
  endfunction

  // Frames that the model drops on their verdict may leave unscanned instead
  function void allow_policy(bit may_drop);
    account_policy  = 1;
    policy_may_drop = may_drop;
    foreach (verdict_action[index])
    if (!expect_egress[index]) by_hash[ingress[index].hash()].push_back(index);
  endfunction

  // A frame the source could not deliver, or gave up at reset, is excused from the count
  function void excuse(tb_packet packet);
    excused[packet.index] = 1;
  endfunction

  // Frames of one flow must leave in arrival order, so the frame matched now must come
  // after the last one matched in its flow. A frame that never leaves then shows up once,
  // as missing, and a swap shows up once, as an order error.
  function void egress(tb_packet packet);
    int unsigned key = packet.hash();
    int candidate = -1;
    int flow;
    if (by_hash.exists(key)) begin
      foreach (by_hash[key][i]) begin
        int index = by_hash[key][i];
        if (matched[index] || !ingress[index].same_bytes(packet)) continue;
        if (candidate < 0 || index < candidate) candidate = index;
      end
    end
    if (candidate < 0) begin
      string seen = "no frame of the pcap";
      foreach (ingress[i])
      if (ingress[i].same_bytes(packet)) begin
        seen = $sformatf("frame %0d (%s)", i, matched[i] ? "already left" :
                         expect_egress[i] ? "expected, not matched" :
                         drop_reason[i] == "" ? "expected dropped" :
                         {"expected dropped: ", drop_reason[i]});
        if (!matched[i]) break;
      end
      unknown_frames++;
      note($sformatf(
           "egress frame of %0d bytes at cycle %0d matches no expected frame, its bytes are those of %s",
           packet.data.size(),
           packet.first_out_cycle,
           seen
           ));
      return;
    end

    flow = flow_of[candidate];
    if (flows_ordered && flow_last.exists(flow) && candidate < flow_last[flow]) begin
      order_errors++;
      note($sformatf(
           "frame %0d of flow %0d left after frame %0d of the same flow",
           candidate,
           flow,
           flow_last[flow]
           ));
    end
    if (!flow_last.exists(flow) || candidate > flow_last[flow]) flow_last[flow] = candidate;
    matched[candidate] = 1;
    matched_frames++;
    if (account_policy && verdict_action.exists(candidate) && packet.tuser[3:2] == 2'd2 &&
        packet.tuser[1:0] == ingress[candidate].port) begin
      unscanned[candidate] = 1;
    end else if (!expect_egress[candidate] || packet.tuser != expect_tuser[candidate]) begin
      tuser_errors++;
      note($sformatf(
           "frame %0d left with tuser %h, expected %h",
           candidate,
           packet.tuser,
           expect_tuser[candidate]
           ));
    end
    if (ingress[candidate].last_in_cycle >= 0) begin
      latency.add(packet.first_out_cycle - ingress[candidate].last_in_cycle);
      frame_latency[candidate] = packet.first_out_cycle - ingress[candidate].last_in_cycle;
      if (packet.data.size() <= TARGET_FRAME_BYTES) begin
        latency_target_sizes.add(packet.first_out_cycle - ingress[candidate].last_in_cycle);
        latency_from_wire.add(packet.first_out_cycle - ingress[candidate].last_wire_cycle);
      end
    end
  endfunction

  // At a reset, a frame of a flow that was taken in full and has not left while a later
  // frame of its flow has left. Egress order alone misses it, since the earlier frame
  // never leaves.
  function int overtaken_at_reset();
    int waiting[int];
    int count = 0;
    if (!flows_ordered) return 0;
    foreach (ingress[i]) begin
      int flow = flow_of[i];
      if (matched[i] && waiting.exists(flow)) begin
        count++;
        note($sformatf("frame %0d of flow %0d left while frame %0d of the same flow was still in the block at the reset",
                       i, flow, waiting[flow]));
      end else if (expect_egress[i] && !matched[i] && !excused[i] &&
                   ingress[i].last_in_cycle >= 0 && !waiting.exists(flow)) begin
        waiting[flow] = i;
      end
    end
    order_errors += count;
    return count;
  endfunction

  function int outstanding(int last = -1);
    int count = 0;
    foreach (ingress[i])
    if ((last < 0 || i <= last) && expect_egress[i] && !matched[i] && !excused[i]) count++;
    return count;
  endfunction

  function int final_check();
    missing = 0;
    policy_drops = 0;
    foreach (ingress[i]) begin
      if (expect_egress[i] && !matched[i] && !excused[i]) begin
        if (policy_may_drop && verdict_action.exists(i)) begin
          policy_drops++;
          continue;
        end
        missing++;
        note($sformatf("frame %0d never left", i));
      end
    end
    $display(
        "%s: %0d frames in, %0d matched, %0d missing, %0d out of order, %0d unknown, %0d tuser errors",
        name, ingress.size(), matched_frames, missing, order_errors, unknown_frames, tuser_errors);
    return missing + order_errors + unknown_frames + tuser_errors;
  endfunction
endclass

class tb_mac_source;
  typedef virtual mgd_axis_if #(
      .DATA_W(DATA_W),
      .USER_W(3)
  ) vif_t;

  vif_t vif;
  string name;
  tb_scoreboard scoreboard;

  int unsigned rate_percent = 100;
  int unsigned fifo_bytes = 32768;
  int unsigned bubble_percent = 0;
  bit gap_jitter = 1;

  // Frames from this index on stay in the MAC until it is cleared
  int hold_from = -1;

  // Held frames stay off the wire too, as a sender that has gone idle, so that a long
  // hold does not fill the FIFO
  bit hold_wire;

  tb_packet packets[$];
  tb_packet accepted[$];
  tb_packet lost[$];
  tb_packet flushed[$];
  int unsigned delivered;

  local real wire_clock;
  local int next_wire;
  local real wire_start[int];
  local tb_packet fifo[$];
  local int fifo_used;
  local int peak_fifo;
  local tb_packet current;
  local int beat;
  local bit presenting;
  local bit active;

  function new(string name, vif_t vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void idle_bus();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tkeep  <= '0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= '0;
  endfunction

  // Frames start arriving on the wire in the next cycle, or with the first one already
  // in, so that it is offered in the next cycle
  function void start(tb_packet frames[$], bit first_ready = 0);
    packets = frames;
    accepted.delete();
    lost.delete();
    flushed.delete();
    delivered  = 0;
    next_wire  = 0;
    wire_clock = real'(tb_cycle + 1);
    if (first_ready && frames.size() > 0)
      wire_clock -= real'(frames[0].data.size() + PREAMBLE_BYTES) / LINE_BYTES_PER_CYCLE + 1.0;
    active = 1;
  endfunction

  // Reset of the block: the frame on the bus and every frame waiting are given up
  function void flush();
    if (current != null) flushed.push_back(current);
    foreach (fifo[i]) flushed.push_back(fifo[i]);
    while (next_wire < packets.size()) flushed.push_back(packets[next_wire++]);
    fifo.delete();
    fifo_used = 0;
    current = null;
    presenting = 0;
    active = 0;
    idle_bus();
  endfunction

  function bit finished();
    return next_wire == packets.size() && fifo.size() == 0 && current == null;
  endfunction

  function int peak_fifo_bytes();
    return peak_fifo;
  endfunction

  // Line time of a frame in cycles, with FCS, preamble and the minimum gap
  local function real line_cycles(tb_packet packet);
    real bytes_per_cycle = LINE_BYTES_PER_CYCLE * real'(rate_percent) / 100.0;
    real slot = real'(packet.data.size() + LINE_OVERHEAD_BYTES) / LINE_BYTES_PER_CYCLE;
    real spread = real'(packet.data.size() + LINE_OVERHEAD_BYTES) / bytes_per_cycle - slot;
    if (gap_jitter && spread > 0.0) spread = spread * real'($urandom_range(200)) / 100.0;
    return slot + spread;
  endfunction

  // Cut-through: a beat can go once its last byte has come off the wire
  local function bit beat_arrived(tb_packet packet, int index);
    int unsigned end_byte = (index + 1) * BEAT_BYTES;
    if (end_byte > packet.data.size()) end_byte = packet.data.size();
    return wire_start[packet.index] + real'(end_byte + PREAMBLE_BYTES) / LINE_BYTES_PER_CYCLE
        <= real'(tb_cycle);
  endfunction

  // The MAC flags bad frames and every frame outside its size range
  function bit flagged(tb_packet packet);
    return packet.mac_error || packet.data.size() < MIN_FRAME_BYTES ||
        packet.data.size() > MAX_FRAME_BYTES;
  endfunction

  local function void drive_beat();
    logic [DATA_W-1:0] data = '0;
    logic [BEAT_BYTES-1:0] keep = '0;
    int unsigned base = beat * BEAT_BYTES;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      if (base + i < current.data.size()) begin
        data[8*i+:8] = current.data[base+i];
        keep[i] = 1'b1;
      end
    end
    vif.tdata  <= data;
    vif.tkeep  <= keep;
    vif.tlast  <= (base + BEAT_BYTES >= current.data.size());
    vif.tuser  <= {flagged(current) && (base + BEAT_BYTES >= current.data.size()), current.port};
    vif.tvalid <= 1'b1;
    presenting = 1;
  endfunction

  local function void wire_step();
    while (active && next_wire < packets.size() && wire_clock <= real'(tb_cycle)) begin
      tb_packet packet = packets[next_wire];
      if (hold_wire && hold_from >= 0 && packet.index >= hold_from) begin
        wire_clock = real'(tb_cycle) + 1.0;
        break;
      end
      next_wire++;
      if (fifo_used + packet.data.size() > fifo_bytes) begin
        lost.push_back(packet);
        if (scoreboard != null) scoreboard.excuse(packet);
      end else begin
        wire_start[packet.index] = wire_clock;
        packet.last_wire_cycle =
            longint'($ceil(wire_clock + real'(packet.data.size() + PREAMBLE_BYTES) / LINE_BYTES_PER_CYCLE));
        fifo.push_back(packet);
        fifo_used += packet.data.size();
        if (fifo_used > peak_fifo) peak_fifo = fifo_used;
      end
      wire_clock += line_cycles(packet);
    end
  endfunction

  task run();
    idle_bus();
    forever begin
      @(posedge vif.clk);

      // Beat taken in the cycle that just ended
      if (presenting && vif.tvalid && vif.tready) begin
        int unsigned sent = current.data.size() - beat * BEAT_BYTES;
        if (sent > BEAT_BYTES) sent = BEAT_BYTES;
        fifo_used -= sent;
        if (beat == 0) begin
          current.first_in_cycle  = tb_cycle;
          current.ingress_time_ns = time_at_cycle(tb_cycle);
        end
        presenting = 0;
        beat++;
        if (beat == current.beats()) begin
          current.last_in_cycle = tb_cycle;
          accepted.push_back(current);
          delivered++;
          current = null;
        end
      end

      wire_step();
      if (current == null && fifo.size() > 0 && (hold_from < 0 || fifo[0].index < hold_from)) begin
        current = fifo.pop_front();
        beat = 0;
      end
      if (!presenting) begin
        if (current != null && beat_arrived(
                current, beat
            ) && $urandom_range(
                99
            ) >= bubble_percent) begin
          drive_beat();
        end else begin
          vif.tvalid <= 1'b0;
        end
      end
    end
  endtask
endclass

class tb_mac_sink;
  typedef virtual mgd_axis_if #(
      .DATA_W(DATA_W),
      .USER_W(4)
  ) vif_t;

  vif_t vif;
  string name;
  tb_scoreboard scoreboard;

  int unsigned ready_percent = 100;
  bit bursty;
  int unsigned burst_max = 64;

  tb_packet received[$];
  int protocol_errors;
  int print_limit = 10;

  local tb_packet current;
  local bit held_valid;
  local logic [DATA_W-1:0] held_data;
  local logic [BEAT_BYTES-1:0] held_keep;
  local logic held_last;
  local logic [3:0] held_user;
  local bit ready;
  local int burst_left;
  local longint ready_until = -1;

  function new(string name, vif_t vif, tb_scoreboard scoreboard);
    this.name = name;
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  local function void error(string text);
    protocol_errors++;
    if (print_limit > 0) begin
      $display("%s: %s at cycle %0d", name, text, tb_cycle);
      print_limit--;
    end
  endfunction

  // A frame that was leaving during a reset of the block is given up
  function void flush();
    current = null;
    held_valid = 0;
  endfunction

  // Ready held high for a while, as when offering a transfer right after a reset
  function void hold_ready(int cycles);
    ready_until = tb_cycle + cycles;
  endfunction

  local function bit next_ready();
    if (tb_cycle < ready_until) return 1;
    if (!bursty) return $urandom_range(99) < ready_percent;

    // A rate of 0 holds egress, and the next burst after it starts ready
    if (ready_percent == 0) begin
      ready = 0;
      burst_left = 0;
      return 0;
    end

    if (burst_left == 0) begin
      ready = !ready;
      if (ready) burst_left = $urandom_range(burst_max, 1);
      else if (ready_percent >= 100) burst_left = 0;
      else burst_left = $urandom_range(burst_max * (100 - ready_percent) / ready_percent + 1, 1);
    end
    if (burst_left > 0) burst_left--;
    return ready;
  endfunction

  local function void take_beat();
    int unsigned count = 0;
    if (current == null) begin
      current = new(-1);
      current.first_out_cycle = tb_cycle;
      current.tuser = vif.tuser;
    end else if (vif.tuser != current.tuser) begin
      error($sformatf("tuser changed within a frame, %h then %h", current.tuser, vif.tuser));
    end
    if (!vif.tlast && !(&vif.tkeep)) error("tkeep not all ones on a beat before the last");
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (vif.tkeep[i]) begin
        if (i != count) error("tkeep not a contiguous run from bit 0");
        current.data.push_back(vif.tdata[8*i+:8]);
        count++;
      end
    end
    if (count == 0) error("beat with no tkeep bit set");
    if (vif.tlast) begin
      current.last_out_cycle = tb_cycle;
      if (current.data.size() < MIN_FRAME_BYTES || current.data.size() > MAX_FRAME_BYTES)
        error($sformatf("egress frame of %0d bytes", current.data.size()));
      received.push_back(current);
      if (scoreboard != null) scoreboard.egress(current);
      current = null;
    end
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if ($isunknown(vif.tvalid)) error("tvalid unknown");

      // A valid beat must stay, unchanged, until it is taken
      if (held_valid) begin
        if (!vif.tvalid) error("tvalid dropped before tready");
        else if (vif.tdata !== held_data || vif.tkeep !== held_keep || vif.tlast !== held_last ||
                 vif.tuser !== held_user)
          error("beat changed while tready was low");
      end
      held_valid = vif.tvalid && !vif.tready;
      held_data  = vif.tdata;
      held_keep  = vif.tkeep;
      held_last  = vif.tlast;
      held_user  = vif.tuser;

      if (vif.tvalid && vif.tready) take_beat();
      vif.tready <= next_ready();
    end
  endtask
endclass
