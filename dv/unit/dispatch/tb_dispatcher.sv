// Unit testbench of the scan policy, the flow tracker's descriptor queue and
// the dispatcher, with models of the flow tracker, the engine slices and the
// completion path
//
// Expectations come from the dispatch rules: the policy decides each packet
// from its class and the registers, the queue hands descriptors on in order
// and never refuses one, every packet leaves once as a job or a direct
// verdict after its link, a packet that took the overload policy at the
// tracker's head gets the overload fate, a flow's packets leave and complete
// in arrival order, a flow has jobs on one slice at most until their verdicts
// are taken, every scan that starts from the flow's carry sees the last
// carry the flow wrote, and a carry acknowledge, which names its job by tag,
// never finds the job's place taken by another job.
module tb_dispatcher;

  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  // Jobs an engine slice holds at most: its job queue, eight descriptors and
  // 32 packets from scan start to verdict
  localparam int unsigned SLICE_HOLD = JOB_QUEUE_DEPTH + 40;
  localparam int NONE = -1;

  logic clk;
  logic rst_n;

  // Policy ports
  logic desc_valid;
  logic desc_ready;
  pkt_desc_t desc;
  logic scan_enable;
  logic fail_closed;
  logic [CLASSES-1:0] class_drop;
  logic [CELL_W:0] overload_threshold;
  logic [CELL_W:0] buffer_cells_used;
  logic image_valid;
  logic tracker_desc_valid;
  logic tracker_desc_ready;
  pkt_desc_t tracker_desc;
  logic tracker_desc_scan;
  logic queue_desc_valid;
  logic queue_desc_ready;
  pkt_desc_t queue_desc;
  logic queue_desc_scan;
  logic fate_valid;
  logic [CELL_W-1:0] fate_head;
  fate_t fate;
  logic count_class_valid;
  pkt_class_e count_class;
  logic count_mac_error_valid;
  logic [PORT_W-1:0] count_mac_error_port;
  logic count_overload_drop;
  logic count_no_table_drop;
  logic count_class_drop;

  // Dispatcher ports
  logic sweep_done;
  logic flow_desc_valid;
  logic flow_desc_ready;
  flow_desc_t flow_desc;
  logic [SLICES-1:0] job_valid;
  logic [SLICES-1:0] job_ready;
  scan_job_t job;
  logic [SLICES-1:0] job_credit;
  logic [SLICES-1:0] slice_finish_ok;
  logic [SLICES-1:0] slice_done;
  logic carry_read_valid;
  logic carry_read_ready;
  flow_handle_t carry_read_flow;
  pkt_id_t carry_read_id;
  logic carry_resp_valid;
  pkt_id_t carry_resp_id;
  carry_t carry_resp;
  logic carry_ack_valid;
  job_tag_t carry_ack_tag;
  logic link_valid;
  logic link_ready;
  release_link_t link;
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;

  mgd_dispatch_policy u_policy (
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
      .tracker_desc_valid(tracker_desc_valid),
      .tracker_desc_ready(tracker_desc_ready),
      .tracker_desc(tracker_desc),
      .tracker_desc_scan(tracker_desc_scan),
      .fate_valid(fate_valid),
      .fate_head(fate_head),
      .fate(fate),
      .count_class_valid(count_class_valid),
      .count_class(count_class),
      .count_mac_error_valid(count_mac_error_valid),
      .count_mac_error_port(count_mac_error_port),
      .count_overload_drop(count_overload_drop),
      .count_no_table_drop(count_no_table_drop),
      .count_class_drop(count_class_drop)
  );

  mgd_flow_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .desc_valid(tracker_desc_valid),
      .desc_ready(tracker_desc_ready),
      .desc(tracker_desc),
      .desc_scan(tracker_desc_scan),
      .tracker_desc_valid(queue_desc_valid),
      .tracker_desc_ready(queue_desc_ready),
      .tracker_desc(queue_desc),
      .tracker_desc_scan(queue_desc_scan)
  );

  mgd_dispatcher dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .flow_desc_valid(flow_desc_valid),
      .flow_desc_ready(flow_desc_ready),
      .flow_desc(flow_desc),
      .fate_valid(fate_valid),
      .fate_head(fate_head),
      .fate(fate),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job(job),
      .job_credit(job_credit),
      .slice_finish_ok(slice_finish_ok),
      .slice_done(slice_done),
      .carry_read_valid(carry_read_valid),
      .carry_read_ready(carry_read_ready),
      .carry_read_flow(carry_read_flow),
      .carry_read_id(carry_read_id),
      .carry_resp_valid(carry_resp_valid),
      .carry_resp_id(carry_resp_id),
      .carry_resp(carry_resp),
      .carry_ack_valid(carry_ack_valid),
      .carry_ack_tag(carry_ack_tag),
      .link_valid(link_valid),
      .link_ready(link_ready),
      .link(link),
      .direct_valid(direct_valid),
      .direct_ready(direct_ready),
      .direct(direct)
  );

  typedef struct packed {
    logic class_valid;
    pkt_class_e pkt_class;
    logic mac_error_valid;
    logic [PORT_W-1:0] mac_error_port;
    logic overload_drop;
    logic no_table_drop;
    logic class_drop;
  } counts_t;

  // Packet records, by packet number
  typedef struct {
    pkt_desc_t desc;
    int flow;
    int flow_index;
    bit tracked;
    bit scan;
    bit policy_scan;
    bit overload;
    bit overload_drop;
    bit carry_in_use;
    bit carry_out_en;
    release_verdict_t verdict;
    int pred;
    bit linked;
    int link_cycle;
    bit issued;
    bit direct_out;
    int slice;
    bit continued;
    int carry_used;
    bit completed;
    bit acked;
    job_tag_t tag;
    bit released;
  } packet_t;

  packet_t pkt[$];
  int head_owner[CELLS];
  logic [PKT_GEN_W-1:0] head_gen[CELLS];
  int unsigned free_heads[$];
  int flows;
  int flow_last[];
  int flow_count[];
  int flow_issued[];
  int flow_completed[];
  int flow_release_cycle[];
  int flow_written[];
  int flow_acked[];
  int flow_held[][$];
  int release_due[$];
  int release_at[$];

  // Tracker model, behind the descriptor queue
  int decided[$];
  int queued[$];
  int tracker_queue[$];
  int tracker_due[$];
  int carry_queue[$];
  int carry_due[$];
  // Acknowledges keep their order within a slice, as the carry pacer and
  // the tracker's holding register do, and interleave across slices
  int ack_queue[SLICES][$];
  int ack_due[SLICES][$];
  int place_owner[SLICES][SLICE_JOBS];
  int unsigned acks_after_verdict;

  // Slice models
  int slice_queue[SLICES][$];
  int slice_scanning[SLICES];
  int slice_left[SLICES];
  int slice_verdicts[SLICES][$];
  int slice_verdict_due[SLICES][$];
  int slice_last_flow[SLICES];
  int slice_saved_flow[SLICES];
  int slice_saved_value[SLICES];
  int unsigned slice_jobs[SLICES];
  int unsigned slice_holding[SLICES];
  bit slice_popped[SLICES];
  int unsigned slice_queue_peak;
  int unsigned slice_count_peak;
  int slice_job_cycle[SLICES];
  int unsigned slice_gap_min;

  counts_t counts_expected;
  int unsigned cycles;
  int unsigned errors;
  int unsigned sent;
  int unsigned send_limit;
  int unsigned links;
  int unsigned jobs;
  int unsigned directs;
  int unsigned completions;
  int unsigned continued_jobs;
  int unsigned carry_reads;
  int unsigned carry_checks;
  int unsigned fate_count[3];
  int unsigned head_overload_count[2];
  int unsigned refusals;
  int unsigned reason_count[8];
  int unsigned class_count[CLASSES];
  bit driving;
  bit refusals_counted;
  bit new_flow_each;
  bit desc_taken;

  // Knobs
  int unsigned desc_percent;
  int unsigned tracker_percent;
  int unsigned tracker_latency;
  int unsigned head_overload_percent;
  int unsigned link_percent;
  int unsigned direct_percent;
  int unsigned carry_percent;
  int unsigned complete_percent;
  int unsigned policy_percent;
  int unsigned scan_percent;
  int unsigned scan_cycles;
  int unsigned pop_percent;
  int unsigned ack_latency;
  int unsigned ack_hold;
  int unsigned verdict_latency;
  bit slices_stalled;
  bit slices_closed;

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
    unscanned_cause_e cause;
    l4 = (d.pkt_class == CLASS_TCP) || (d.pkt_class == CLASS_UDP);
    scan = 1'b0;
    drop = 1'b0;
    reason = DROP_NONE;
    cause = CAUSE_NONE;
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
      cause = CAUSE_NO_TABLE;
      counts.no_table_drop = drop;
    end else if (buffer_cells_used > overload_threshold) begin
      drop = fail_closed;
      reason = drop ? DROP_OVERLOAD : DROP_NONE;
      cause = CAUSE_OVERLOAD;
      counts.overload_drop = drop;
    end else begin
      scan = 1'b1;
    end
    verdict = '0;
    verdict.id = d.id;
    verdict.drop = drop;
    verdict.reason = reason;
    verdict.status = STATUS_UNSCANNED;
    verdict.action = drop ? ACTION_DROP : ACTION_PASS;
    verdict.cause = cause;
  endtask

  function automatic scan_job_t job_of(input int n);
    scan_job_t j;
    j = '0;
    j.id = pkt[n].desc.id;
    j.payload_offset = pkt[n].desc.payload_offset;
    j.payload_len = pkt[n].desc.payload_len;
    j.protocols[PROTO_TCP_BIT] = pkt[n].desc.pkt_class == CLASS_TCP;
    j.protocols[PROTO_UDP_BIT] = pkt[n].desc.pkt_class == CLASS_UDP;
    j.src_port = pkt[n].desc.tuple.src_port;
    j.dst_port = pkt[n].desc.tuple.dst_port;
    // A SYN's payload is numbered from the next sequence number
    j.tcp_seq = pkt[n].desc.tcp_seq
        + 32'(pkt[n].desc.pkt_class == CLASS_TCP && pkt[n].desc.tcp_flags[1]);
    j.carry_out_en = pkt[n].carry_out_en;
    return j;
  endfunction

  // A descriptor names its flow in the low word of the source address
  function automatic pkt_desc_t random_desc(input int unsigned head, input int flow);
    pkt_desc_t   d;
    int unsigned pick;
    d = '0;
    head_gen[head] = head_gen[head] + 1'b1;
    d.id.head = CELL_W'(head);
    d.id.gen = head_gen[head];
    d.port = PORT_W'($urandom);
    pick = $urandom % 100;
    if (pick < scan_percent) begin
      d.pkt_class = (flow % 3 == 2) ? CLASS_UDP : CLASS_TCP;
    end else begin
      d.pkt_class = pkt_class_e'(2 + $urandom % 7);
    end
    d.pkt_len = PKT_LEN_W'(MIN_PKT_BYTES + $urandom % (MAX_PKT_BYTES - MIN_PKT_BYTES + 1));
    if ((d.pkt_class == CLASS_TCP) || (d.pkt_class == CLASS_UDP)) begin
      d.payload_offset = PKT_LEN_W'(42 + 4 * ($urandom % 40));
      d.payload_len = PKT_LEN_W'($urandom % 1500);
      d.tuple.src_ip = {96'd0, 32'(flow)};
      d.tuple.dst_ip = {$urandom, $urandom, $urandom, $urandom};
      d.tuple.src_port = 16'(flow);
      d.tuple.dst_port = 16'($urandom);
      d.tuple.protocol = (d.pkt_class == CLASS_TCP) ? 8'd6 : 8'd17;
    end
    if (d.pkt_class == CLASS_TCP) begin
      d.tcp_seq   = $urandom;
      d.tcp_flags = 8'($urandom);
    end
    d.timestamp = {$urandom, $urandom};
    return d;
  endfunction

  function automatic int packet_of(input pkt_id_t id, input string where);
    int n;
    n = head_owner[id.head];
    if (n == NONE || pkt[n].desc.id !== id) begin
      $fatal(1, "%s: unknown packet head %0d gen %0d", where, id.head, id.gen);
    end
    return n;
  endfunction

  // Descriptor source
  int next_flow;

  always @(negedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
    end else if (!desc_valid || desc_taken) begin
      if (driving && sent < send_limit && free_heads.size() != 0 &&
          ($urandom % 100) < desc_percent) begin
        int unsigned head;
        int flow;
        head = free_heads.pop_front();
        if (new_flow_each) begin
          flow = next_flow;
          next_flow = (next_flow + 1) % flows;
        end else begin
          flow = $urandom % flows;
        end
        desc <= random_desc(head, flow);
        desc_valid <= 1'b1;
        sent <= sent + 1;
      end else begin
        desc_valid <= 1'b0;
      end
    end
  end

  // Policy inputs and output backpressure
  always @(negedge clk) begin
    link_ready <= ($urandom % 100) < link_percent;
    direct_ready <= ($urandom % 100) < direct_percent;
    queue_desc_ready <= rst_n && (($urandom % 100) < tracker_percent);
    carry_read_ready <= ($urandom % 100) < carry_percent;
    if (($urandom % 100) < policy_percent) begin
      scan_enable <= ($urandom % 8) != 0;
      image_valid <= ($urandom % 8) != 0;
      fail_closed <= 1'($urandom);
      class_drop <= CLASSES'($urandom);
      overload_threshold <= (CELL_W + 1)'(4000 + $urandom % 200);
    end
    if (policy_percent != 0) begin
      buffer_cells_used <= (CELL_W + 1)'(3950 + $urandom % 200 + (($urandom % 4 == 0) ? 3000 : 0));
    end
  end

  // Tracker model outputs: descriptors in order after a delay, carry
  // responses in request order, acknowledges one a cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      flow_desc_valid  <= 1'b0;
      carry_resp_valid <= 1'b0;
      carry_ack_valid  <= 1'b0;
    end else begin
      if (tracker_queue.size() != 0 && tracker_due[0] <= int'(cycles)) begin
        int n;
        n = tracker_queue[0];
        flow_desc_valid <= 1'b1;
        flow_desc.desc <= pkt[n].desc;
        flow_desc.scan <= pkt[n].scan;
        flow_desc.tracked <= pkt[n].tracked;
        flow_desc.flow <= pkt[n].tracked ? flow_handle_t'(pkt[n].flow) : '0;
        flow_desc.tcp_case <= TCP_CASE_NONE;
        flow_desc.carry_in_use <= pkt[n].carry_in_use;
        flow_desc.carry_out_en <= pkt[n].carry_out_en;
        flow_desc.pred <= (pkt[n].pred != NONE) ? pkt[pkt[n].pred].desc.id : '0;
        flow_desc.pred_valid <= pkt[n].pred != NONE;
        flow_desc.overload <= pkt[n].overload;
        flow_desc.overload_drop <= pkt[n].overload_drop;
      end else begin
        flow_desc_valid <= 1'b0;
        flow_desc <= '0;
      end
      if (carry_queue.size() != 0 && carry_due[0] <= int'(cycles)) begin
        int n;
        n = carry_queue.pop_front();
        void'(carry_due.pop_front());
        carry_resp_valid <= 1'b1;
        carry_resp_id <= pkt[n].desc.id;
        carry_resp <= '0;
        carry_resp.valid <= 1'b1;
        carry_resp.next_seq <= 32'(flow_acked[pkt[n].flow]);
        carry_resp.image_gen <= IMAGE_GEN_W'(pkt[n].flow);
      end else begin
        carry_resp_valid <= 1'b0;
      end
      carry_ack_valid <= 1'b0;
      carry_ack_tag <= job_tag_t'($urandom);
      begin
        int unsigned first;
        bit sent_ack;
        first = $urandom % SLICES;
        sent_ack = 1'b0;
        for (int i = 0; i < SLICES; i++) begin
          int k;
          k = (first + i) % SLICES;
          if (!sent_ack && ack_queue[k].size() != 0 && ack_due[k][0] <= int'(cycles)) begin
            int n;
            n = ack_queue[k].pop_front();
            void'(ack_due[k].pop_front());
            carry_ack_valid <= 1'b1;
            carry_ack_tag <= pkt[n].tag;
            sent_ack = 1'b1;
          end
        end
      end
    end
  end

  // Slice models: a job queue of JOB_QUEUE_DEPTH places, one packet in scan
  // and at most SLICE_HOLD jobs from job to verdict. A slice is ready while
  // its queue has room, and returns a credit in the cycle after each pop.
  always @(negedge clk) begin
    int unsigned pick;
    int chosen;
    for (int k = 0; k < SLICES; k++) begin
      job_ready[k] <= rst_n && (slice_queue[k].size() < JOB_QUEUE_DEPTH);
      job_credit[k] <= rst_n && slice_popped[k];
      slice_popped[k] = 1'b0;
    end
    chosen = NONE;
    pick   = $urandom % SLICES;
    for (int i = 0; i < SLICES; i++) begin
      int k;
      k = (pick + i) % SLICES;
      if (chosen == NONE && slice_verdicts[k].size() != 0 && slice_verdict_due[k][0] <= int'(cycles)
          && slice_finish_ok[k] && ($urandom % 100) < complete_percent) begin
        chosen = k;
      end
    end
    for (int k = 0; k < SLICES; k++) begin
      slice_done[k] <= rst_n && (k == chosen);
    end
  end

  // Scoreboard and models
  always @(posedge clk) begin
    counts_t counts_seen;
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
      counts_seen.overload_drop = count_overload_drop;
      counts_seen.no_table_drop = count_no_table_drop;
      counts_seen.class_drop = count_class_drop;
      if (counts_seen !== counts_expected) begin
        $error("counter pulses %p, expected %p", counts_seen, counts_expected);
        errors++;
      end
      counts_expected = '0;
      counts_expected.pkt_class = CLASS_TCP;

      // Descriptor decided by the policy, looked up by the tracker model
      desc_taken <= desc_valid && desc_ready;
      if (desc_valid && desc_ready) begin
        bit scan;
        release_verdict_t verdict;
        counts_t counts;
        packet_t p;
        int n;
        decide(desc, scan, verdict, counts);
        counts_expected = counts;
        if (!counts.mac_error_valid) begin
          counts_expected.mac_error_port = '0;
        end
        n = pkt.size();
        p = '{default: 0};
        p.desc = desc;
        p.tracked = (desc.pkt_class == CLASS_TCP) || (desc.pkt_class == CLASS_UDP);
        p.policy_scan = scan;
        // The tracker model applies the overload policy at its head to some
        // scanned packets, tracked or not, as a lookup that missed its cache
        if (scan && ($urandom % 100) < head_overload_percent) begin
          scan = 1'b0;
          p.overload = 1'b1;
          p.overload_drop = 1'($urandom);
          p.tracked = 1'($urandom);
          verdict.drop = p.overload_drop;
          verdict.reason = p.overload_drop ? DROP_OVERLOAD : DROP_NONE;
          verdict.action = p.overload_drop ? ACTION_DROP : ACTION_PASS;
          head_overload_count[p.overload_drop]++;
        end
        p.flow = p.tracked ? int'(desc.tuple.src_ip[31:0]) : NONE;
        p.scan = scan;
        p.carry_in_use = scan && desc.pkt_class == CLASS_TCP && ($urandom % 100 < 70);
        p.carry_out_en = scan && desc.pkt_class == CLASS_TCP && ($urandom % 100 < 80);
        p.verdict = verdict;
        p.pred = NONE;
        p.slice = NONE;
        p.carry_used = NONE;
        if (p.tracked) begin
          if (flow_last[p.flow] != NONE && !pkt[flow_last[p.flow]].released) begin
            p.pred = flow_last[p.flow];
          end
          p.flow_index = flow_count[p.flow];
          flow_count[p.flow]++;
          flow_last[p.flow] = n;
        end
        pkt.push_back(p);
        head_owner[desc.id.head] = n;
        decided.push_back(n);
        queued.push_back(n);
        if (scan) fate_count[0]++;
        else fate_count[verdict.drop?2 : 1]++;
        if (!scan) reason_count[verdict.reason]++;
        class_count[desc.pkt_class]++;
      end
      if (desc_valid && !desc_ready && refusals_counted) begin
        refusals++;
      end

      // Policy output: every decided descriptor in order, with its scan flag
      if (tracker_desc_valid && tracker_desc_ready) begin
        int n;
        if (decided.size() == 0) begin
          $fatal(1, "policy passes on a descriptor it never took");
        end
        n = decided.pop_front();
        if (tracker_desc !== pkt[n].desc || tracker_desc_scan !== pkt[n].policy_scan) begin
          $error("policy passed on %p scan %0d, expected packet %0d", tracker_desc,
                 tracker_desc_scan, n);
          errors++;
        end
      end

      // Descriptor queue: the policy's descriptors in order, to the tracker model
      if (queue_desc_valid && queue_desc_ready) begin
        int n;
        if (queued.size() == 0) begin
          $fatal(1, "descriptor queue hands on a descriptor it was never given");
        end
        n = queued.pop_front();
        if (queue_desc !== pkt[n].desc || queue_desc_scan !== pkt[n].policy_scan) begin
          $error("descriptor queue hands on %p scan %0d, expected packet %0d", queue_desc,
                 queue_desc_scan, n);
          errors++;
        end
        tracker_queue.push_back(n);
        tracker_due.push_back(int'(cycles) + int'($urandom % (tracker_latency + 1)));
      end
      if (flow_desc_valid && flow_desc_ready) begin
        void'(tracker_queue.pop_front());
        void'(tracker_due.pop_front());
      end

      // Links, in arrival order with the tracker's predecessor
      if (link_valid && link_ready) begin
        int n;
        n = packet_of(link.id, "link");
        if (pkt[n].linked || link.pkt_len !== pkt[n].desc.pkt_len || link.port !== pkt[n].desc.port
            || link.pred_valid !== (pkt[n].pred != NONE)
            || (link.pred_valid && link.pred !== pkt[pkt[n].pred].desc.id)) begin
          $error("link for packet %0d: pred %0d/%0d valid %0d, expected pred packet %0d, linked %0d at %0d, now %0d", n,
                 link.pred.head, link.pred.gen, link.pred_valid, pkt[n].pred, pkt[n].linked, pkt[n].link_cycle, cycles);
          errors++;
        end
        pkt[n].linked = 1'b1;
        pkt[n].link_cycle = cycles;
        links++;
      end

      // Carry reads: the flow has no carry write outstanding
      if (carry_read_valid && carry_read_ready) begin
        int n;
        n = packet_of(carry_read_id, "carry read");
        if (pkt[n].flow != int'(carry_read_flow) || !pkt[n].carry_in_use) begin
          $error("carry read for packet %0d flow %0d", n, carry_read_flow);
          errors++;
        end
        if (flow_written[pkt[n].flow] != flow_acked[pkt[n].flow]) begin
          $error("carry read of flow %0d before its last write was acknowledged", pkt[n].flow);
          errors++;
        end
        carry_queue.push_back(n);
        carry_due.push_back(int'(cycles) + 1 + int'($urandom % 6));
        carry_reads++;
      end
      if (carry_ack_valid) begin
        int n;
        n = place_owner[carry_ack_tag.slice][carry_ack_tag.index];
        if (n == NONE || !pkt[n].carry_out_en || pkt[n].acked) begin
          $fatal(1, "carry acknowledge for slice %0d place %0d, which holds no write", carry_ack_tag.slice,
                 carry_ack_tag.index);
        end
        pkt[n].acked = 1'b1;
        flow_acked[pkt[n].flow] = n + 1;
        foreach (slice_verdicts[carry_ack_tag.slice][i]) begin
          if (slice_verdicts[carry_ack_tag.slice][i] == n
              && slice_verdict_due[carry_ack_tag.slice][i] < int'(cycles)) begin
            acks_after_verdict++;
          end
        end
      end

      // Direct verdicts: the fate, after the link, in flow order
      if (direct_valid && direct_ready) begin
        int n;
        n = packet_of(direct.id, "direct verdict");
        if (pkt[n].scan || direct !== pkt[n].verdict) begin
          $error("direct verdict %p for packet %0d, expected %p", direct, n, pkt[n].verdict);
          errors++;
        end
        if (!pkt[n].linked || pkt[n].link_cycle >= int'(cycles)) begin
          $error("direct verdict of packet %0d before its link", n);
          errors++;
        end
        if (pkt[n].issued) begin
          $error("packet %0d left twice", n);
          errors++;
        end
        pkt[n].issued = 1'b1;
        pkt[n].direct_out = 1'b1;
        if (pkt[n].tracked) begin
          if (flow_issued[pkt[n].flow] != pkt[n].flow_index) begin
            $error("flow %0d: packet %0d left out of order", pkt[n].flow, n);
            errors++;
          end
          if (flow_held[pkt[n].flow].size() != 0) begin
            $error("flow %0d: direct verdict while a job is held", pkt[n].flow);
            errors++;
          end
          flow_issued[pkt[n].flow]++;
        end
        complete(n);
        directs++;
      end

      // Jobs
      for (int k = 0; k < SLICES; k++) begin
        if (job_valid[k] && !job_ready[k]) begin
          $error("job to slice %0d with its %0d queue places full", k, JOB_QUEUE_DEPTH);
          errors++;
        end
        if (job_valid[k] && job_ready[k]) begin
          int n;
          scan_job_t expect_job;
          n = packet_of(job.id, "job");
          expect_job = job_of(n);
          expect_job.continue_flow = job.continue_flow;
          expect_job.carry_in = job.carry_in;
          expect_job.tag = job.tag;
          if (int'(job.tag.slice) != k || place_owner[k][job.tag.index] != NONE) begin
            $error("job of packet %0d to slice %0d names slice %0d place %0d, held by packet %0d",
                   n, k, job.tag.slice, job.tag.index, place_owner[k][job.tag.index]);
            errors++;
          end
          place_owner[k][job.tag.index] = n;
          if (slice_job_cycle[k] != NONE && int'(cycles) - slice_job_cycle[k] < int'(slice_gap_min)) begin
            slice_gap_min = cycles - slice_job_cycle[k];
          end
          slice_job_cycle[k] = cycles;
          if (!pkt[n].scan || job !== expect_job) begin
            $error("job %p, expected %p", job, expect_job);
            errors++;
          end
          if (!pkt[n].linked || pkt[n].link_cycle >= int'(cycles)) begin
            $error("job of packet %0d before its link", n);
            errors++;
          end
          if (pkt[n].issued) begin
            $error("packet %0d left twice", n);
            errors++;
          end
          if (job.continue_flow && (!pkt[n].carry_in_use || slice_last_flow[k] != pkt[n].flow)) begin
            $error("packet %0d continues flow %0d on slice %0d, which last had flow %0d", n,
                   pkt[n].flow, k, slice_last_flow[k]);
            errors++;
          end
          if (pkt[n].carry_in_use && !job.continue_flow && !job.carry_in.valid) begin
            $error("packet %0d starts from its carry but brings none", n);
            errors++;
          end
          if (!pkt[n].carry_in_use && (job.carry_in.valid || job.continue_flow)) begin
            $error("packet %0d brings a carry it must not use", n);
            errors++;
          end
          if (pkt[n].tracked) begin
            if (flow_issued[pkt[n].flow] != pkt[n].flow_index) begin
              $error("flow %0d: packet %0d left out of order", pkt[n].flow, n);
              errors++;
            end
            foreach (flow_held[pkt[n].flow][i]) begin
              if (pkt[flow_held[pkt[n].flow][i]].slice != k) begin
                $error("flow %0d: packet %0d to slice %0d while packet %0d is held on slice %0d",
                       pkt[n].flow, n, k, flow_held[pkt[n].flow][i],
                       pkt[flow_held[pkt[n].flow][i]].slice);
                errors++;
              end
            end
            flow_issued[pkt[n].flow]++;
            flow_held[pkt[n].flow].push_back(n);
            slice_last_flow[k] = pkt[n].flow;
          end else begin
            slice_last_flow[k] = NONE;
          end
          pkt[n].issued = 1'b1;
          pkt[n].slice = k;
          pkt[n].tag = job.tag;
          pkt[n].continued = job.continue_flow;
          pkt[n].carry_used = job.carry_in.valid ? int'(job.carry_in.next_seq) : NONE;
          slice_queue[k].push_back(n);
          if (32'(slice_queue[k].size()) > slice_queue_peak) begin
            slice_queue_peak = slice_queue[k].size();
          end
          slice_jobs[k]++;
          slice_holding[k]++;
          if (job.continue_flow) continued_jobs++;
          jobs++;
        end
      end

      // Verdicts taken: the carry was acknowledged, and in flow order
      for (int k = 0; k < SLICES; k++) begin
        if (slice_done[k]) begin
          int n;
          n = slice_verdicts[k].pop_front();
          void'(slice_verdict_due[k].pop_front());
          slice_holding[k]--;
          if (pkt[n].carry_out_en && !pkt[n].acked) begin
            $error("verdict of packet %0d taken before its carry acknowledge", n);
            errors++;
          end
          place_owner[k][pkt[n].tag.index] = NONE;
          if (pkt[n].tracked) begin
            if (flow_held[pkt[n].flow].size() == 0 || flow_held[pkt[n].flow][0] != n) begin
              $error("flow %0d: verdict of packet %0d out of order", pkt[n].flow, n);
              errors++;
            end else begin
              void'(flow_held[pkt[n].flow].pop_front());
            end
          end
          complete(n);
        end
      end

      // The job count never refuses a slice that has room
      for (int k = 0; k < SLICES; k++) begin
        if (32'(dut.slice_job_count_q[k]) > slice_count_peak) begin
          slice_count_peak = 32'(dut.slice_job_count_q[k]);
        end
        if (job_ready[k] && 32'(dut.slice_job_count_q[k]) >= SLICE_JOBS) begin
          $error("slice %0d has room but holds %0d jobs, the dispatcher's limit", k,
                 dut.slice_job_count_q[k]);
          errors++;
        end
      end

      // Slice progress
      for (int k = 0; k < SLICES; k++) begin
        if (slice_scanning[k] != NONE) begin
          if (slice_left[k] != 0) begin
            slice_left[k]--;
          end else begin
            int n;
            n = slice_scanning[k];
            if (pkt[n].carry_out_en) begin
              flow_written[pkt[n].flow] = n + 1;
              slice_saved_flow[k] = pkt[n].flow;
              slice_saved_value[k] = n + 1;
              ack_queue[k].push_back(n);
              ack_due[k].push_back(int'(cycles) + 2 + int'(ack_hold)
                                   + int'($urandom % (ack_latency + 1)));
            end
            slice_verdicts[k].push_back(n);
            slice_verdict_due[k].push_back(int'(cycles) + int'(verdict_latency));
            slice_scanning[k] = NONE;
          end
        end
        if (slice_scanning[k] == NONE && slice_queue[k].size() != 0 && !slices_stalled
            && !slices_closed && slice_holding[k] - slice_queue[k].size() < SLICE_HOLD - JOB_QUEUE_DEPTH
            && ($urandom % 100) < pop_percent) begin
          int n;
          n = slice_queue[k].pop_front();
          slice_popped[k] = 1'b1;
          start_scan(k, n);
          slice_scanning[k] = n;
          slice_left[k] = $urandom % scan_cycles;
        end
      end

      // Releases, in flow order after completion
      for (int i = release_due.size() - 1; i >= 0; i--) begin
        if (release_at[i] <= int'(cycles)) begin
          int n;
          n = release_due[i];
          pkt[n].released = 1'b1;
          head_owner[pkt[n].desc.id.head] = NONE;
          free_heads.push_back(32'(pkt[n].desc.id.head));
          release_due.delete(i);
          release_at.delete(i);
        end
      end
    end
  end

  // A scan that starts from the flow's carry must see the flow's last write
  task automatic start_scan(input int k, input int n);
    int used;
    if (!pkt[n].carry_in_use) return;
    if (pkt[n].continued) begin
      used = (slice_saved_flow[k] == pkt[n].flow) ? slice_saved_value[k] : NONE;
    end else begin
      used = pkt[n].carry_used;
    end
    if (used != flow_written[pkt[n].flow]) begin
      $error("packet %0d of flow %0d scans from carry %0d, the flow last wrote %0d", n,
             pkt[n].flow, used, flow_written[pkt[n].flow]);
      errors++;
    end
    carry_checks++;
  endtask

  task automatic complete(input int n);
    int at;
    if (pkt[n].tracked) begin
      if (flow_completed[pkt[n].flow] != pkt[n].flow_index) begin
        $error("flow %0d: packet %0d completed out of order", pkt[n].flow, n);
        errors++;
      end
      flow_completed[pkt[n].flow]++;
      at = int'(cycles) + 4 + int'($urandom % 30);
      if (at <= flow_release_cycle[pkt[n].flow]) at = flow_release_cycle[pkt[n].flow] + 1;
      flow_release_cycle[pkt[n].flow] = at;
    end else begin
      at = int'(cycles) + 4 + int'($urandom % 30);
    end
    pkt[n].completed = 1'b1;
    release_due.push_back(n);
    release_at.push_back(at);
    completions++;
  endtask

  // Model state after a reset: every packet in the block is lost
  task automatic clear_model();
    pkt.delete();
    decided.delete();
    queued.delete();
    tracker_queue.delete();
    tracker_due.delete();
    carry_queue.delete();
    carry_due.delete();
    release_due.delete();
    release_at.delete();
    free_heads.delete();
    for (int unsigned c = 0; c < CELLS; c++) begin
      free_heads.push_back(c);
      head_owner[c] = NONE;
    end
    free_heads.shuffle();
    flow_last = new[flows];
    flow_count = new[flows];
    flow_issued = new[flows];
    flow_completed = new[flows];
    flow_release_cycle = new[flows];
    flow_written = new[flows];
    flow_acked = new[flows];
    flow_held = new[flows];
    for (int f = 0; f < flows; f++) begin
      flow_last[f] = NONE;
    end
    for (int k = 0; k < SLICES; k++) begin
      slice_queue[k].delete();
      slice_verdicts[k].delete();
      slice_verdict_due[k].delete();
      slice_scanning[k] = NONE;
      slice_left[k] = 0;
      slice_last_flow[k] = NONE;
      slice_saved_flow[k] = NONE;
      slice_saved_value[k] = 0;
      slice_holding[k] = 0;
      slice_popped[k] = 1'b0;
      ack_queue[k].delete();
      ack_due[k].delete();
      foreach (place_owner[k][i]) place_owner[k][i] = NONE;
      slice_job_cycle[k] = NONE;
    end
    counts_expected = '0;
    counts_expected.pkt_class = CLASS_TCP;
  endtask

  function automatic bit all_done();
    foreach (pkt[n]) begin
      if (!pkt[n].released) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(input string phase);
    int unsigned limit;
    limit = 0;
    while (sent < send_limit || desc_valid || !all_done()) begin
      @(posedge clk);
      limit++;
      if (limit > 300_000) begin
        $fatal(1, "%s: stuck with %0d links, %0d jobs, %0d direct verdicts of %0d packets", phase,
               links, jobs, directs, sent);
      end
    end
    $display("%s: %0d packets, %0d jobs (%0d continued), %0d direct verdicts, %0d carry reads",
             phase, sent, jobs, continued_jobs, directs, carry_reads);
  endtask

  task automatic run_phase(input string phase, input int unsigned packets);
    send_limit = sent + packets;
    driving = 1'b1;
    drain(phase);
    driving = 1'b0;
  endtask

  task automatic quiet_defaults();
    desc_percent = 100;
    tracker_percent = 100;
    tracker_latency = 0;
    link_percent = 100;
    direct_percent = 100;
    carry_percent = 100;
    complete_percent = 100;
    policy_percent = 0;
    scan_enable = 1'b1;
    image_valid = 1'b1;
    fail_closed = 1'b0;
    overload_threshold = '1;
    buffer_cells_used = '0;
    scan_cycles = 1;
    pop_percent = 100;
    ack_latency = 4;
    ack_hold = 0;
    verdict_latency = 2;
    slices_stalled = 1'b0;
    slices_closed = 1'b0;
    new_flow_each = 1'b0;
    head_overload_percent = 0;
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
    flow_desc = '0;
    // Generations start known, so no X reaches a descriptor in four-state runs
    foreach (head_gen[c]) head_gen[c] = '0;
    flows = 24;
    next_flow = 0;
    class_drop = 9'h0E0;
    quiet_defaults();
    scan_percent = 70;
    scan_cycles  = 24;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (sweep_done);

    // Random policy, flows and backpressure everywhere
    for (int round = 0; round < 6; round++) begin
      policy_percent = 5;
      flows          = (round % 2 == 0) ? 24 : 200;
      clear_model();
      desc_percent     = 30 + $urandom % 71;
      tracker_percent  = 30 + $urandom % 71;
      tracker_latency  = $urandom % 12;
      link_percent     = 20 + $urandom % 81;
      direct_percent   = 20 + $urandom % 81;
      carry_percent    = 20 + $urandom % 81;
      complete_percent = 20 + $urandom % 81;
      scan_cycles      = 1 + $urandom % 60;
      pop_percent      = 20 + $urandom % 81;
      ack_latency      = 10 + $urandom % 40;
      verdict_latency  = $urandom % 20;
      head_overload_percent = (round % 3 == 0) ? 0 : 5 + $urandom % 20;
      run_phase($sformatf("random round %0d", round), 3000);
    end

    // One flow bursting, so the slice continues it with its own carry
    quiet_defaults();
    scan_percent = 100;
    flows = 1;
    clear_model();
    scan_cycles = 30;
    ack_latency = 40;
    verdict_latency = 20;
    run_phase("one flow", 500);
    if (continued_jobs == 0) begin
      $fatal(1, "a bursting flow was never continued on its slice");
    end

    // Scanned packets of many flows at full input rate, every slice free
    quiet_defaults();
    scan_percent = 100;
    flows = 64;
    new_flow_each = 1'b1;
    clear_model();
    phase_cycles = cycles;
    phase_jobs   = jobs;
    slice_gap_min = 1_000_000;
    slice_queue_peak = 0;
    run_phase("scan at full rate", 4000);
    job_rate = real'(jobs - phase_jobs) / real'(cycles - phase_cycles);
    $display("jobs at full rate: %0.3f per cycle, %0.1f Mpps at 400 MHz, one slice every %0d cycles at most, at most %0d jobs in a slice's queue",
             job_rate, 400.0 * job_rate, slice_gap_min, slice_queue_peak);
    if (job_rate < 0.49) begin
      $fatal(1, "fewer than one job every two cycles with every slice free");
    end

    // Slices that hold many jobs: one-cycle scans, verdicts 55 cycles after
    // them and carry acknowledges 40 cycles after that, as the engine slice
    // keeps 32 packets between scan start and verdict
    quiet_defaults();
    scan_percent = 100;
    flows = 256;
    new_flow_each = 1'b1;
    clear_model();
    verdict_latency = 55;
    ack_latency = 40;
    slice_count_peak = 0;
    run_phase("slices holding many jobs", 4000);
    $display("slices holding many jobs: at most %0d jobs in one slice, limit %0d",
             slice_count_peak, SLICE_JOBS);
    if (slice_count_peak <= 8) begin
      $fatal(1, "no slice held more than 8 jobs");
    end

    // Carry acknowledges held back 100 to 300 cycles past the scan, long
    // after each verdict is ready, and interleaved across slices. Every
    // verdict must wait for its own job's acknowledge, and no job may take
    // a place whose acknowledge is still to come.
    quiet_defaults();
    scan_percent = 100;
    flows = 256;
    new_flow_each = 1'b1;
    clear_model();
    verdict_latency = 0;
    ack_hold = 100;
    ack_latency = 200;
    acks_after_verdict = 0;
    phase_jobs = jobs;
    run_phase("acknowledges after the verdict", 4000);
    $display("acknowledges after the verdict: %0d of %0d jobs acknowledged after their verdict was ready",
             acks_after_verdict, jobs - phase_jobs);
    if (acks_after_verdict < (jobs - phase_jobs) / 3) begin
      $fatal(1, "only %0d acknowledges came after their verdict was ready", acks_after_verdict);
    end

    // Fill the ready list to the buffer's packet count, then drain it
    quiet_defaults();
    scan_percent = 100;
    flows = CELLS;
    new_flow_each = 1'b1;
    clear_model();
    slices_stalled = 1'b1;
    send_limit = sent + CELLS;
    driving = 1'b1;
    wait (sent == send_limit);
    repeat (200) @(posedge clk);
    if (32'(dut.u_ready_list.list_count_q) + 32'(dut.u_ready_list.staging_count)
        + (JOB_QUEUE_DEPTH + 1) * SLICES < CELLS) begin
      $fatal(1, "ready list holds only %0d packets", dut.u_ready_list.list_count_q);
    end
    slices_stalled = 1'b0;
    drain("ready list filled");
    driving = 1'b0;

    // The same with every slice closed from the start, as when each one is
    // busy with a jumbo frame. Each slice takes the jobs its queue holds, and
    // the ready list takes every other packet the buffer can hold, less the
    // two in its staging queue.
    quiet_defaults();
    scan_percent = 100;
    flows = CELLS;
    new_flow_each = 1'b1;
    clear_model();
    slices_closed = 1'b1;
    send_limit = sent + CELLS;
    driving = 1'b1;
    phase_cycles = cycles;
    phase_jobs = jobs;
    while (32'(dut.u_ready_list.list_count_q) + 32'(dut.u_ready_list.staging_count)
        + (jobs - phase_jobs) < CELLS) begin
      @(posedge clk);
      if (cycles - phase_cycles > 4 * CELLS) begin
        $fatal(1, "ready list holds only %0d of %0d packets with every slice closed",
               dut.u_ready_list.list_count_q, CELLS);
      end
    end
    $display("ready list full: %0d packets in the list, %0d in staging, after %0d cycles",
             dut.u_ready_list.list_count_q, dut.u_ready_list.staging_count, cycles - phase_cycles);
    repeat (50) @(posedge clk);
    if (jobs - phase_jobs != SLICES * JOB_QUEUE_DEPTH) begin
      $fatal(1, "%0d jobs left while every slice was closed, not one for each of the %0d queue places",
             jobs - phase_jobs, SLICES * JOB_QUEUE_DEPTH);
    end
    slices_closed = 1'b0;
    drain("ready list full");
    driving = 1'b0;

    // Tracker stalled: the queue takes the descriptors of every packet that
    // admission lets into the buffer, and ingress is never refused
    quiet_defaults();
    scan_percent = 70;
    flows = 200;
    clear_model();
    tracker_percent = 0;
    refusals = 0;
    refusals_counted = 1'b1;
    send_limit = sent + CELLS - MAX_PKT_CELLS;
    driving = 1'b1;
    wait (sent == send_limit);
    repeat (50) @(posedge clk);
    $display("tracker stalled: %0d descriptors queued, %0d cycles refused", u_queue.count_q,
             refusals);
    if (32'(u_queue.count_q) != CELLS - MAX_PKT_CELLS || queued.size() != CELLS - MAX_PKT_CELLS) begin
      $fatal(1, "queue holds %0d descriptors, the model %0d", u_queue.count_q, queued.size());
    end
    if (refusals != 0) begin
      $fatal(1, "the policy was refused in %0d cycles while the tracker stalled", refusals);
    end
    refusals_counted = 1'b0;
    tracker_percent = 30;
    drain("tracker backlog drained");
    driving = 1'b0;

    // Reset in mid-traffic, then traffic again from the first cycle after it
    quiet_defaults();
    scan_percent = 70;
    scan_cycles = 24;
    flows = 24;
    for (int round = 0; round < 3; round++) begin
      policy_percent = 5;
      desc_percent = 80;
      link_percent = 70;
      direct_percent = 70;
      complete_percent = 70;
      ack_latency = 30;
      send_limit = sent + 100_000;
      driving = 1'b1;
      repeat (200 + $urandom % 500) @(negedge clk);
      rst_n = 1'b0;
      repeat (1 + $urandom % 4) @(negedge clk);
      clear_model();
      send_limit = sent;
      rst_n = 1'b1;
      wait (sweep_done);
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
    if (head_overload_count[0] == 0 || head_overload_count[1] == 0) begin
      $fatal(1, "overload at the tracker's head: %0d forwarded, %0d dropped",
             head_overload_count[0], head_overload_count[1]);
    end
    if (carry_reads == 0 || carry_checks == 0) begin
      $fatal(1, "no carry read (%0d) or carry check (%0d)", carry_reads, carry_checks);
    end
    $display("fates: %0d scanned, %0d forwarded, %0d dropped", fate_count[0], fate_count[1],
             fate_count[2]);
    $display("overload at the tracker's head: %0d forwarded, %0d dropped", head_overload_count[0],
             head_overload_count[1]);
    $display("%0d jobs continued on their slice, %0d carry reads, %0d carry checks",
             continued_jobs, carry_reads, carry_checks);
    foreach (slice_jobs[k]) begin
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
