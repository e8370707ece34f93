// Release scheduler unit testbench
//
// A dispatcher model issues links, with predecessors taken from a flow model
// that follows the release notices, and verdicts arrive later in random order
// on the direct port and every slice port. Egress and drop outputs stall at
// random. The scoreboard checks that every packet is released exactly once,
// after its verdict and in flow order, with the status, port, length and drop
// reason that its own verdict and its predecessor's drop-flow hand-down give.
// Expectations come from those rules alone; a link that races with its
// predecessor's release may go either way and is checked for consistency.
// The rate mode links minimum-size packets of eight flows as fast as they are
// taken, each behind its flow's last packet, with verdicts in flow order, and
// fails unless a packet is released every two cycles.
module tb_release;
  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned CHANNELS = SLICES + 1;
  localparam int unsigned DIRECT = SLICES;
  localparam int unsigned FLOWS = 16;
  localparam int NONE = -1;

  `include "mgd_tb_harness.svh"

  // DUT ports
  logic sweep_done;
  logic link_valid;
  logic link_valid_drive;
  logic link_ready;
  release_link_t link;
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;
  logic [SLICES-1:0] slice_verdict_valid;
  logic [SLICES-1:0] slice_verdict_ready;
  verdict_t slice_verdict[SLICES];
  logic egress_job_valid;
  logic egress_job_ready;
  pkt_id_t egress_job_id;
  logic [PKT_LEN_W-1:0] egress_job_len;
  egress_user_t egress_job_user;
  logic drop_valid;
  logic drop_ready;
  pkt_id_t drop_id;
  logic [PKT_LEN_W-1:0] drop_len;
  drop_reason_e drop_reason;
  logic release_notice_valid;
  pkt_id_t release_notice_id;
  logic count_flow_drop_valid;
  logic count_overload_forward;
  logic count_no_table_forward;

  mgd_release dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .link_valid(link_valid),
      .link_ready(link_ready),
      .link(link),
      .direct_valid(direct_valid),
      .direct_ready(direct_ready),
      .direct(direct),
      .slice_verdict_valid(slice_verdict_valid),
      .slice_verdict_ready(slice_verdict_ready),
      .slice_verdict(slice_verdict),
      .egress_job_valid(egress_job_valid),
      .egress_job_ready(egress_job_ready),
      .egress_job_id(egress_job_id),
      .egress_job_len(egress_job_len),
      .egress_job_user(egress_job_user),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_id(drop_id),
      .drop_len(drop_len),
      .drop_reason(drop_reason),
      .release_notice_valid(release_notice_valid),
      .release_notice_id(release_notice_id),
      .count_flow_drop_valid(count_flow_drop_valid),
      .count_overload_forward(count_overload_forward),
      .count_no_table_forward(count_no_table_forward)
  );

  // Settings
  int unsigned packets;
  int unsigned head_pool;
  int unsigned link_pct;
  int unsigned stale_pct;
  int unsigned verdict_delay_max;
  int unsigned egress_ready_pct;
  int unsigned drop_ready_pct;
  int unsigned drop_flow_pct;
  bit random_phase;
  bit rate_mode;
  int unsigned rate_flows;
  int unsigned rate_delay;
  int unsigned rate_next_flow;
  int unsigned rate_first_link;
  int unsigned rate_last_notice;

  // Packet records
  typedef struct {
    int flow;
    pkt_id_t id;
    int unsigned len;
    logic [PORT_W-1:0] port;
    bit pred_valid;
    int pred;
    bit pred_stale;
    int channel;
    action_e action;
    bit matched;
    logic [STAT_GROUP_W-1:0] group;
    bit drop;
    drop_reason_e reason;
    egress_status_e status;
    bit drop_flow;
    unscanned_cause_e cause;
    int link_cycle;
    int verdict_cycle;
    int notice_cycle;
    bit released;
    bit consumed;
    bit out_drop;
    drop_reason_e out_reason;
    int inherit;
  } packet_t;

  packet_t pkt[];
  int head_owner[CELLS];
  logic [PKT_GEN_W-1:0] head_gen[CELLS];
  int unsigned free_heads[$];
  int flow_last[FLOWS];
  int flow_last_released[FLOWS];
  int unsigned linked_count;
  int unsigned consumed_count;

  // Expected counter pulses
  int unsigned expect_flow_drops_min;
  int unsigned seen_flow_drops;
  int unsigned ambiguous_links;
  int unsigned certain_links;
  int unsigned inherited_drops;
  int unsigned expect_overload_forwards;
  int unsigned expect_no_table_forwards;
  int unsigned seen_overload_forwards;
  int unsigned seen_no_table_forwards;
  int unsigned phase_start;
  int unsigned phase_first;
  int unsigned link_wait_cycles;

  // Verdict queues per channel: packet numbers with their earliest cycle
  int unsigned channel_queue[CHANNELS][$];
  int unsigned channel_due[CHANNELS][$];
  bit channel_busy[CHANNELS];
  int unsigned channel_packet[CHANNELS];

  // Packet creation
  function automatic int unsigned new_packet(int flow, int forced_head, bit stale_pred);
    int unsigned n;
    int unsigned head;
    int unsigned choice;
    n = linked_count;
    if (forced_head >= 0) begin
      head = forced_head;
      foreach (free_heads[i]) if (free_heads[i] == head) free_heads.delete(i);
    end else begin
      choice = $urandom_range(free_heads.size() - 1);
      head   = free_heads[choice];
      free_heads.delete(choice);
    end
    head_gen[head] = head_gen[head] + 1'b1;
    head_owner[head] = n;
    pkt[n].flow = flow;
    pkt[n].id.head = CELL_W'(head);
    pkt[n].id.gen = head_gen[head];
    pkt[n].len = $urandom_range(MAX_PKT_BYTES, MIN_PKT_BYTES);
    pkt[n].port = PORT_W'($urandom);
    pkt[n].pred = flow_last[flow];
    pkt[n].pred_stale = 1'b0;
    pkt[n].pred_valid = 1'b0;
    if (flow_last[flow] != NONE) begin
      if (!pkt[flow_last[flow]].released) begin
        pkt[n].pred_valid = 1'b1;
      end else if (stale_pred) begin
        pkt[n].pred_valid = 1'b1;
        pkt[n].pred_stale = 1'b1;
      end
    end
    pkt[n].link_cycle = NONE;
    pkt[n].verdict_cycle = NONE;
    pkt[n].notice_cycle = NONE;
    pkt[n].released = 1'b0;
    pkt[n].consumed = 1'b0;
    flow_last[flow] = n;
    return n;
  endfunction

  // Verdict of a packet, drawn when it is linked
  task automatic draw_verdict(int unsigned n, int channel, action_e action, bit direct_drop,
                              drop_reason_e direct_reason);
    pkt[n].channel = channel;
    if (channel == DIRECT) begin
      pkt[n].action = ACTION_PASS;
      pkt[n].matched = 1'b0;
      pkt[n].group = '0;
      pkt[n].drop = direct_drop;
      pkt[n].reason = direct_drop ? direct_reason : DROP_NONE;
      pkt[n].status = STATUS_UNSCANNED;
      pkt[n].drop_flow = direct_drop && (direct_reason == DROP_FLOW_FLAG);
      pkt[n].cause = unscanned_cause_e'(2'($urandom_range(2)));
    end else begin
      pkt[n].action = action;
      pkt[n].matched = (action != ACTION_PASS) || ($urandom_range(1) == 1);
      pkt[n].group = STAT_GROUP_W'($urandom);
      pkt[n].drop = (action == ACTION_DROP) || (action == ACTION_DROP_FLOW);
      pkt[n].reason = pkt[n].drop ? DROP_VERDICT : DROP_NONE;
      pkt[n].status = (action == ACTION_ALERT) ? STATUS_ALERTED : STATUS_SCANNED;
      pkt[n].drop_flow = (action == ACTION_DROP_FLOW);
      pkt[n].cause = CAUSE_NONE;
    end
  endtask

  task automatic draw_random_verdict(int unsigned n);
    int unsigned pick;
    action_e action;
    drop_reason_e reasons[4];
    reasons = '{DROP_CLASS, DROP_MAC_ERROR, DROP_OVERLOAD, DROP_FLOW_FLAG};
    pick = $urandom_range(99);
    if (pick < 25) begin
      draw_verdict(n, DIRECT, ACTION_PASS, 1'($urandom_range(1)), reasons[$urandom_range(3)]);
    end else begin
      pick = $urandom_range(99);
      if (pick < drop_flow_pct) action = ACTION_DROP_FLOW;
      else if (pick < drop_flow_pct + 10) action = ACTION_DROP;
      else if (pick < drop_flow_pct + 30) action = ACTION_ALERT;
      else action = ACTION_PASS;
      draw_verdict(n, $urandom_range(SLICES - 1), action, 1'b0, DROP_NONE);
    end
  endtask

  task automatic schedule_verdict(int unsigned n, int unsigned delay);
    int c;
    c = pkt[n].channel;
    channel_queue[c].push_back(n);
    channel_due[c].push_back(cycle + delay);
  endtask

  // Link of a packet to its predecessor, as far as timing can decide it
  typedef enum {
    LINK_NO,
    LINK_YES,
    LINK_EITHER
  } link_e;

  function automatic link_e link_state(int unsigned n);
    int p;
    if (!pkt[n].pred_valid || pkt[n].pred_stale) return LINK_NO;
    p = pkt[n].pred;
    if (pkt[p].verdict_cycle == NONE || pkt[n].link_cycle < pkt[p].verdict_cycle) return LINK_YES;
    if (pkt[p].notice_cycle != NONE && pkt[n].link_cycle > pkt[p].notice_cycle) return LINK_NO;
    return LINK_EITHER;
  endfunction

  // Three-valued: 0 no, 1 yes, 2 either, resolved by what was seen where possible
  localparam int UNKNOWN = 2;

  function automatic int hands_down(int unsigned n);
    return pkt[n].drop_flow ? 1 : pkt[n].inherit;
  endfunction

  // Outcome check when a packet leaves on egress or drop
  task automatic check_outcome(int unsigned n, bit out_drop, drop_reason_e out_reason,
                               logic [PKT_LEN_W-1:0] out_len, string where);
    link_e state;
    int pred_hands;
    int inherit;
    if (!pkt[n].released) $fatal(1, "packet %0d left on %s before its release notice", n, where);
    if (pkt[n].consumed) $fatal(1, "packet %0d left twice", n);
    if (out_len !== PKT_LEN_W'(pkt[n].len)) $fatal(1, "packet %0d: length %0d", n, out_len);
    state = link_state(n);
    pred_hands = (state == LINK_NO) ? 0 : hands_down(pkt[n].pred);
    if (state == LINK_NO || pred_hands == 0) inherit = 0;
    else if (state == LINK_YES) inherit = pred_hands;
    else inherit = UNKNOWN;
    if (state == LINK_EITHER) ambiguous_links++;
    if (state == LINK_YES) certain_links++;
    if (pkt[n].drop) begin
      if (!out_drop || out_reason != pkt[n].reason) begin
        $fatal(1, "packet %0d: own drop (reason %0d) left as drop=%0d reason %0d", n,
               pkt[n].reason, out_drop, out_reason);
      end
    end else if (inherit == 1) begin
      if (!out_drop || out_reason != DROP_FLOW_FLAG) begin
        $fatal(1, "packet %0d: predecessor %0d handed down drop-flow, not dropped", n, pkt[n].pred);
      end
    end else if (inherit == 0 && out_drop) begin
      $fatal(1, "packet %0d dropped (reason %0d) with no drop verdict or hand-down", n, out_reason);
    end else if (out_drop && out_reason != DROP_FLOW_FLAG) begin
      $fatal(1, "packet %0d: inherited drop with reason %0d", n, out_reason);
    end
    if (out_drop && !pkt[n].drop) inherited_drops++;
    if (!out_drop && pkt[n].cause == CAUSE_OVERLOAD) expect_overload_forwards++;
    if (!out_drop && pkt[n].cause == CAUSE_NO_TABLE) expect_no_table_forwards++;
    if (inherit == 1 && !pkt[n].drop) expect_flow_drops_min++;
    if (inherit == UNKNOWN && !pkt[n].drop) inherit = int'(out_drop);
    pkt[n].inherit = inherit;
    pkt[n].out_drop = out_drop;
    pkt[n].out_reason = out_reason;
    pkt[n].consumed = 1'b1;
    consumed_count++;
    free_heads.push_back(32'(pkt[n].id.head));
  endtask

  function automatic int packet_of(pkt_id_t id, string where);
    int n;
    n = head_owner[id.head];
    if (n == NONE || pkt[n].id !== id) begin
      $fatal(1, "%s: unknown packet id head %0d gen %0d", where, id.head, id.gen);
    end
    return n;
  endfunction

  // Link driver
  assign link_valid = link_valid_drive;

  bit link_busy;
  int unsigned link_packet;

  task automatic drive_link(int unsigned n);
    link_valid_drive <= 1'b1;
    link.id <= pkt[n].id;
    link.pred <= pkt[n].pred_valid ? pkt[pkt[n].pred].id : '0;
    link.pred_valid <= pkt[n].pred_valid;
    link.pkt_len <= PKT_LEN_W'(pkt[n].len);
    link.port <= pkt[n].port;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (link_busy && link_ready) begin
        pkt[link_packet].link_cycle = cycle;
        link_busy = 1'b0;
        if (rate_mode && random_phase) begin
          if (link_packet == phase_first) rate_first_link = cycle;
          draw_verdict(link_packet, pkt[link_packet].flow % SLICES, ACTION_PASS, 1'b0, DROP_NONE);
          schedule_verdict(link_packet, rate_delay);
        end else if (random_phase) begin
          draw_random_verdict(link_packet);
          schedule_verdict(link_packet, $urandom_range(verdict_delay_max));
        end
      end else if (link_ready) begin
        $fatal(1, "link_ready without a link");
      end
      if (link_ready && !sweep_done) $fatal(1, "link taken during the sweep");
      if (link_valid && !link_ready && sweep_done) link_wait_cycles++;
      if (!link_busy && random_phase && linked_count < packets && free_heads.size() != 0
          && $urandom_range(
              99
          ) < link_pct) begin
        if (rate_mode) begin
          link_packet = new_packet(rate_next_flow, -1, 1'b0);
          pkt[link_packet].len = MIN_PKT_BYTES;
          rate_next_flow = (rate_next_flow + 1) % rate_flows;
        end else begin
          link_packet = new_packet($urandom_range(FLOWS - 1), -1, $urandom_range(99) < stale_pct);
        end
        linked_count++;
        link_busy = 1'b1;
      end
      if (link_busy) begin
        drive_link(link_packet);
      end else begin
        link_valid_drive <= 1'b0;
        link <= '0;
      end
    end
  end

  // Verdict drivers
  task automatic drive_channel(int c, bit valid, int unsigned n);
    if (c == DIRECT) begin
      direct_valid <= valid;
      direct.id <= pkt[n].id;
      direct.drop <= pkt[n].drop;
      direct.reason <= pkt[n].reason;
      direct.status <= pkt[n].status;
      direct.action <= pkt[n].drop_flow ? ACTION_DROP_FLOW : ACTION_PASS;
      direct.cause <= pkt[n].cause;
    end else begin
      verdict_t v;
      v = '0;
      v.id = pkt[n].id;
      v.action = pkt[n].action;
      v.matched = pkt[n].matched;
      v.stat_group = pkt[n].group;
      slice_verdict_valid[c] <= valid;
      slice_verdict[c] <= v;
    end
  endtask

  function automatic bit channel_ready(int c);
    return (c == DIRECT) ? direct_ready : slice_verdict_ready[c];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (channel_busy[c] && channel_ready(c)) begin
          int unsigned n;
          n = channel_packet[c];
          if (pkt[n].link_cycle == NONE)
            $fatal(1, "verdict of packet %0d taken before its link", n);
          pkt[n].verdict_cycle = cycle;
          channel_busy[c] = 1'b0;
        end else if (channel_ready(c)) begin
          $fatal(1, "verdict channel %0d ready without valid", c);
        end
        if (!channel_busy[c] && channel_queue[c].size() != 0 && channel_due[c][0] <= cycle) begin
          channel_packet[c] = channel_queue[c].pop_front();
          void'(channel_due[c].pop_front());
          channel_busy[c] = 1'b1;
        end
        drive_channel(c, channel_busy[c], channel_busy[c] ? channel_packet[c] : 0);
      end
    end
  end

  // Release notices: after the verdict and in flow order
  always @(posedge clk) begin
    if (rst_n && release_notice_valid) begin
      int n;
      int f;
      n = packet_of(release_notice_id, "release notice");
      if (pkt[n].released) $fatal(1, "packet %0d released twice", n);
      if (pkt[n].verdict_cycle == NONE) $fatal(1, "packet %0d released before its verdict", n);
      f = pkt[n].flow;
      if (flow_last_released[f] != NONE && flow_last_released[f] > n) begin
        $fatal(1, "flow %0d: packet %0d released after packet %0d", f, n, flow_last_released[f]);
      end
      if (pkt[n].pred_valid && !pkt[n].pred_stale && !pkt[pkt[n].pred].released) begin
        $fatal(1, "packet %0d released before its predecessor %0d", n, pkt[n].pred);
      end
      flow_last_released[f] = n;
      pkt[n].released = 1'b1;
      pkt[n].notice_cycle = cycle;
      rate_last_notice = cycle;
    end
  end

  // Egress and drop outputs with backpressure
  always @(posedge clk) begin
    if (rst_n) begin
      if (egress_job_valid && egress_job_ready) begin
        int n;
        n = packet_of(egress_job_id, "egress job");
        if (egress_job_user.status !== pkt[n].status || egress_job_user.port !== pkt[n].port) begin
          $fatal(1, "packet %0d: egress user %p", n, egress_job_user);
        end
        check_outcome(n, 1'b0, DROP_NONE, egress_job_len, "egress");
      end
      if (drop_valid && drop_ready) begin
        int n;
        n = packet_of(drop_id, "drop");
        check_outcome(n, 1'b1, drop_reason, drop_len, "drop");
      end
      egress_job_ready <= ($urandom_range(99) < egress_ready_pct);
      drop_ready <= ($urandom_range(99) < drop_ready_pct);
    end
  end

  // Counter pulses. An unscanned forward is counted with its release notice.
  always @(posedge clk) begin
    if (rst_n) begin
      if (count_flow_drop_valid) seen_flow_drops++;
      if (count_overload_forward) seen_overload_forwards++;
      if (count_no_table_forward) seen_no_table_forwards++;
      if (count_overload_forward || count_no_table_forward) begin
        int n;
        if (!release_notice_valid || count_overload_forward && count_no_table_forward) begin
          $fatal(1, "unscanned forward pulses %b%b without one release notice",
                 count_overload_forward, count_no_table_forward);
        end
        n = packet_of(release_notice_id, "unscanned forward pulse");
        if (pkt[n].drop || pkt[n].cause != (count_overload_forward ? CAUSE_OVERLOAD
                                                                   : CAUSE_NO_TABLE)) begin
          $fatal(1, "packet %0d (drop %0d, cause %s) counted as an unscanned forward", n,
                 pkt[n].drop, pkt[n].cause.name());
        end
      end
    end
  end

  // Directed steps
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic link_now(int unsigned n);
    link_packet = n;
    link_busy   = 1'b1;
    while (link_busy) @(posedge clk);
  endtask

  task automatic wait_notice(int unsigned n);
    int unsigned start;
    start = cycle;
    while (!pkt[n].released) begin
      @(posedge clk);
      if (cycle - start > 200) $fatal(1, "packet %0d not released", n);
    end
  endtask

  task automatic wait_consumed(int unsigned n);
    while (!pkt[n].consumed) @(posedge clk);
  endtask

  // DR-03: a predecessor's head cell is reused by another flow's packet
  // before the successor's link, which names the old generation
  task automatic head_reuse_case();
    int unsigned a;
    int unsigned q;
    int unsigned s;
    int unsigned r;
    int unsigned head;
    a = new_packet(1, -1, 1'b0);
    linked_count++;
    head = 32'(pkt[a].id.head);
    link_now(a);
    draw_verdict(a, 0, ACTION_PASS, 1'b0, DROP_NONE);
    schedule_verdict(a, 0);
    wait_consumed(a);
    q = new_packet(2, head, 1'b0);
    linked_count++;
    if (pkt[q].id.head != pkt[a].id.head) $fatal(1, "head reuse setup failed");
    link_now(q);
    s = new_packet(1, -1, 1'b1);
    linked_count++;
    if (!pkt[s].pred_stale || pkt[s].pred != a) $fatal(1, "stale link setup failed");
    link_now(s);
    r = new_packet(2, -1, 1'b0);
    linked_count++;
    if (!pkt[r].pred_valid || pkt[r].pred != q) $fatal(1, "successor link setup failed");
    link_now(r);
    draw_verdict(s, 1, ACTION_PASS, 1'b0, DROP_NONE);
    schedule_verdict(s, 0);
    draw_verdict(r, 2, ACTION_PASS, 1'b0, DROP_NONE);
    schedule_verdict(r, 0);
    wait_notice(s);
    wait_cycles(50);
    if (pkt[q].released || pkt[r].released) $fatal(1, "DR-03: packet released too early");
    draw_verdict(q, 3, ACTION_DROP_FLOW, 1'b0, DROP_NONE);
    schedule_verdict(q, 0);
    wait_notice(r);
    wait_consumed(r);
    if (!pkt[r].out_drop || pkt[r].out_reason != DROP_FLOW_FLAG) begin
      $fatal(1, "DR-03: successor of a drop-flow packet was not dropped");
    end
    if (pkt[s].out_drop) $fatal(1, "DR-03: stale link inherited a drop");
    $display("tb_release: head reuse case passed");
  endtask

  // A successor's link and its predecessor's verdict in adjacent cycles, so
  // the verdict must see the successor written one cycle before
  task automatic adjacent_case();
    int unsigned p;
    int unsigned q;
    p = new_packet(3, -1, 1'b0);
    linked_count++;
    link_now(p);
    q = new_packet(3, -1, 1'b0);
    linked_count++;
    if (!pkt[q].pred_valid || pkt[q].pred != p) $fatal(1, "adjacent link setup failed");
    draw_verdict(p, 0, ACTION_DROP_FLOW, 1'b0, DROP_NONE);
    draw_verdict(q, 1, ACTION_PASS, 1'b0, DROP_NONE);
    schedule_verdict(p, 0);
    link_now(q);
    while (pkt[p].verdict_cycle == NONE) @(posedge clk);
    if (pkt[p].verdict_cycle != pkt[q].link_cycle + 1) begin
      $fatal(1, "adjacent case: verdict at %0d, link at %0d", pkt[p].verdict_cycle,
             pkt[q].link_cycle);
    end
    schedule_verdict(q, 0);
    wait_consumed(q);
    if (!pkt[q].out_drop || pkt[q].out_reason != DROP_FLOW_FLAG) begin
      $fatal(1, "adjacent case: successor not dropped");
    end
    $display("tb_release: adjacent link and verdict case passed");
  endtask

  // Unscanned forwards behind a drop-flow packet are dropped and counted
  // only under drop-flow, and one on another flow is counted as forwarded
  task automatic unscanned_case();
    int unsigned p;
    int unsigned q;
    int unsigned r;
    int unsigned overload_before;
    int unsigned no_table_before;
    overload_before = seen_overload_forwards;
    no_table_before = seen_no_table_forwards;
    p = new_packet(4, -1, 1'b0);
    linked_count++;
    link_now(p);
    q = new_packet(4, -1, 1'b0);
    linked_count++;
    link_now(q);
    r = new_packet(5, -1, 1'b0);
    linked_count++;
    link_now(r);
    if (!pkt[q].pred_valid || pkt[q].pred != p) $fatal(1, "unscanned case setup failed");
    draw_verdict(q, DIRECT, ACTION_PASS, 1'b0, DROP_NONE);
    pkt[q].cause = CAUSE_OVERLOAD;
    schedule_verdict(q, 0);
    draw_verdict(r, DIRECT, ACTION_PASS, 1'b0, DROP_NONE);
    pkt[r].cause = CAUSE_NO_TABLE;
    schedule_verdict(r, 0);
    wait_cycles(20);
    draw_verdict(p, 0, ACTION_DROP_FLOW, 1'b0, DROP_NONE);
    schedule_verdict(p, 0);
    wait_consumed(q);
    wait_consumed(r);
    wait_cycles(4);
    if (!pkt[q].out_drop || pkt[q].out_reason != DROP_FLOW_FLAG) begin
      $fatal(1, "unscanned case: forward behind a drop-flow packet was not dropped");
    end
    if (seen_overload_forwards != overload_before
        || seen_no_table_forwards != no_table_before + 1) begin
      $fatal(1, "unscanned case: %0d overload and %0d no-image forwards counted, expected 0 and 1",
             seen_overload_forwards - overload_before, seen_no_table_forwards - no_table_before);
    end
    $display("tb_release: unscanned forward case passed");
  endtask

  // Main sequence
  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    packets = 3000;
    head_pool = 64;
    link_pct = 60;
    stale_pct = 0;
    verdict_delay_max = 60;
    egress_ready_pct = 60;
    drop_ready_pct = 60;
    drop_flow_pct = 2;
    rate_mode = 1'b0;
    rate_flows = 8;
    rate_delay = 24;
    rate_next_flow = 0;
    case (mode)
      "random": ;
      "reuse": begin
        head_pool = 12;
        stale_pct = 40;
        verdict_delay_max = 30;
      end
      "stall": begin
        egress_ready_pct = 10;
        drop_ready_pct = 15;
        link_pct = 90;
      end
      "burst": begin
        link_pct = 100;
        verdict_delay_max = 4;
        egress_ready_pct = 100;
        drop_ready_pct = 100;
        head_pool = 256;
      end
      "rate": begin
        link_pct = 100;
        egress_ready_pct = 100;
        drop_ready_pct = 100;
        head_pool = 256;
        rate_mode = 1'b1;
      end
      default:  $fatal(1, "unknown mode %s", mode);
    endcase
    void'($value$plusargs("packets=%d", packets));
    $display("tb_release: mode %s, %0d packets", mode, packets);

    pkt = new[packets + 16];
    foreach (head_owner[h]) head_owner[h] = NONE;
    foreach (head_gen[h]) head_gen[h] = PKT_GEN_W'($urandom);
    for (int unsigned i = 0; i < head_pool; i++) free_heads.push_back((i * 677 + 5) % CELLS);
    foreach (flow_last[f]) flow_last[f] = NONE;
    foreach (flow_last_released[f]) flow_last_released[f] = NONE;
    random_phase = 1'b0;
    link_busy = 1'b0;
    link_valid_drive = 1'b0;
    link = '0;
    direct_valid = 1'b0;
    direct = '0;
    slice_verdict_valid = '0;
    foreach (slice_verdict[s]) slice_verdict[s] = '0;
    egress_job_ready = 1'b0;
    drop_ready = 1'b0;

    harness_release_reset(5);
    @(posedge clk);

    // A link offered during the sweep waits for its end
    begin
      int unsigned first;
      first = new_packet(0, -1, 1'b0);
      linked_count++;
      link_now(first);
      draw_verdict(first, DIRECT, ACTION_PASS, 1'b0, DROP_NONE);
      schedule_verdict(first, 0);
      wait_consumed(first);
    end

    head_reuse_case();
    adjacent_case();
    unscanned_case();
    packets += linked_count;
    phase_start = cycle;
    phase_first = linked_count;
    if (rate_mode) begin
      foreach (flow_last[f]) flow_last[f] = NONE;
    end
    random_phase = 1'b1;

    while (consumed_count < packets) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d of %0d packets out", consumed_count, packets);
      end
    end
    repeat (20) @(posedge clk);

    if (seen_flow_drops != inherited_drops || seen_flow_drops < expect_flow_drops_min) begin
      $fatal(1, "flow drop pulses %0d, inherited drops %0d", seen_flow_drops, inherited_drops);
    end
    if (seen_overload_forwards != expect_overload_forwards
        || seen_no_table_forwards != expect_no_table_forwards) begin
      $fatal(1, "unscanned forward pulses %0d and %0d, forwarded %0d and %0d",
             seen_overload_forwards, seen_no_table_forwards, expect_overload_forwards,
             expect_no_table_forwards);
    end
    $display("tb_release: %0d overload and %0d no-image forwards counted",
             seen_overload_forwards, seen_no_table_forwards);
    $display("tb_release: %0d cycles, %0d certain links, %0d racing links, %0d inherited drops",
             cycle, certain_links, ambiguous_links, inherited_drops);
    $display("tb_release: %0d packets in %0d cycles of random traffic, link held %0d cycles",
             packets - phase_first, cycle - phase_start, link_wait_cycles);
    if (rate_mode) begin
      int unsigned rate_packets;
      int unsigned rate_cycles;
      rate_packets = packets - phase_first;
      rate_cycles  = rate_last_notice - rate_first_link + 1;
      if (certain_links < rate_packets - rate_flows) begin
        $fatal(1, "rate: only %0d of %0d packets were linked behind a live predecessor",
               certain_links, rate_packets);
      end
      $display("tb_release: rate %0d linked packets in %0d cycles, %0.1f Mpps at 400 MHz",
               rate_packets, rate_cycles, 400.0 * rate_packets / rate_cycles);
      if (rate_cycles > 2 * rate_packets + rate_delay + 16) begin
        $fatal(1, "rate: %0d cycles for %0d linked packets, more than one every two cycles",
               rate_cycles, rate_packets);
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
