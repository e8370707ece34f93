// Completion path unit testbench
//
// Slices and the direct port offer verdicts at random, a tracker model takes
// completions with backpressure and answers each in order after a random
// delay with random drop-flow and dropped-range flags, and release takes the
// results with backpressure. Every verdict must leave once, on its own slice
// port when the flow keeps it, and otherwise as a direct drop with the reason
// that the rules give. Every slice verdict is counted once under its own
// action and group, whatever its flow made of it.
module tb_completion;
  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned PACKETS = 6000;
  localparam int DIRECT = SLICES;

  `include "mgd_tb_harness.svh"

  logic [SLICES-1:0] slice_verdict_valid;
  logic [SLICES-1:0] slice_verdict_ready;
  verdict_t slice_verdict[SLICES];
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;
  logic completion_valid;
  logic completion_ready;
  flow_completion_t completion;
  logic result_valid;
  flow_result_t result;
  logic [SLICES-1:0] release_slice_valid;
  logic [SLICES-1:0] release_slice_ready;
  verdict_t release_slice[SLICES];
  logic release_direct_valid;
  logic release_direct_ready;
  release_verdict_t release_direct;
  logic count_verdict_valid;
  action_e count_verdict_action;
  logic count_group_valid;
  logic [STAT_GROUP_W-1:0] count_group;

  mgd_completion dut (
      .clk(clk),
      .rst_n(rst_n),
      .slice_verdict_valid(slice_verdict_valid),
      .slice_verdict_ready(slice_verdict_ready),
      .slice_verdict(slice_verdict),
      .direct_valid(direct_valid),
      .direct_ready(direct_ready),
      .direct(direct),
      .completion_valid(completion_valid),
      .completion_ready(completion_ready),
      .completion(completion),
      .result_valid(result_valid),
      .result(result),
      .release_slice_valid(release_slice_valid),
      .release_slice_ready(release_slice_ready),
      .release_slice(release_slice),
      .release_direct_valid(release_direct_valid),
      .release_direct_ready(release_direct_ready),
      .release_direct(release_direct),
      .count_verdict_valid(count_verdict_valid),
      .count_verdict_action(count_verdict_action),
      .count_group_valid(count_group_valid),
      .count_group(count_group)
  );

  typedef struct {
    int source;
    verdict_t verdict;
    release_verdict_t direct;
    bit drop_flow;
    bit drop_range;
    bit completed;
    bit out;
  } packet_t;

  packet_t pkt[PACKETS];
  int unsigned offered;
  int unsigned outs;
  int unsigned flow_drops;
  int unsigned range_drops;
  int unsigned own_drops;
  int source_queue[SLICES+1][$];
  bit source_taken[SLICES+1];
  int answer_queue[$];
  int answer_due[$];
  flow_completion_t answer_completion[$];
  int unsigned action_counted[4];
  int unsigned action_expected[4];
  int unsigned group_counted[1<<STAT_GROUP_W];
  int unsigned group_expected[1<<STAT_GROUP_W];

  // Packet IDs are the packet numbers
  function automatic pkt_id_t id_of(int n);
    pkt_id_t id;
    id.head = CELL_W'(n);
    id.gen  = PKT_GEN_W'(n >> CELL_W);
    return id;
  endfunction

  function automatic int number_of(pkt_id_t id);
    return int'(id.head) + (int'(id.gen) << CELL_W);
  endfunction

  task automatic make_packet(int n);
    int unsigned  pick;
    drop_reason_e reasons[4];
    reasons = '{DROP_CLASS, DROP_MAC_ERROR, DROP_OVERLOAD, DROP_NO_TABLE};
    pkt[n].source = $urandom_range(SLICES);
    pkt[n].verdict = '0;
    pkt[n].direct = '0;
    if (pkt[n].source == DIRECT) begin
      pkt[n].direct.id = id_of(n);
      pkt[n].direct.drop = 1'($urandom_range(1));
      pkt[n].direct.reason = pkt[n].direct.drop ? reasons[$urandom_range(3)] : DROP_NONE;
      pkt[n].direct.status = STATUS_UNSCANNED;
      pkt[n].direct.action = pkt[n].direct.drop ? ACTION_DROP : ACTION_PASS;
      pkt[n].direct.cause = unscanned_cause_e'(2'($urandom_range(2)));
    end else begin
      pick = $urandom_range(99);
      pkt[n].verdict.id = id_of(n);
      pkt[n].verdict.action = (pick < 10) ? ACTION_DROP : (pick < 15) ? ACTION_DROP_FLOW
          : (pick < 40) ? ACTION_ALERT : ACTION_PASS;
      pkt[n].verdict.matched = (pkt[n].verdict.action != ACTION_PASS) || 1'($urandom_range(1));
      pkt[n].verdict.stat_group = STAT_GROUP_W'($urandom);
      action_expected[int'(pkt[n].verdict.action)]++;
      if (pkt[n].verdict.matched) group_expected[int'(pkt[n].verdict.stat_group)]++;
    end
    pkt[n].drop_flow  = $urandom_range(99) < 10;
    pkt[n].drop_range = $urandom_range(99) < 10;
    source_queue[pkt[n].source].push_back(n);
  endtask

  // Verdict sources hold each verdict until it is taken
  always @(negedge clk) begin
    for (int s = 0; s <= SLICES; s++) begin
      bit valid;
      int n;
      valid = rst_n && source_queue[s].size() != 0 && $urandom_range(99) < 60;
      n = valid ? source_queue[s][0] : 0;
      if (s == DIRECT) begin
        if (!direct_valid || source_taken[s]) begin
          direct_valid <= valid;
          direct <= valid ? pkt[n].direct : '0;
        end
      end else if (!slice_verdict_valid[s] || source_taken[s]) begin
        slice_verdict_valid[s] <= valid;
        slice_verdict[s] <= valid ? pkt[n].verdict : '0;
      end
    end
  end

  // Tracker model: answers in completion order, with no backpressure
  always @(negedge clk) begin
    completion_ready <= rst_n && $urandom_range(99) < 70;
    release_direct_ready <= $urandom_range(99) < 70;
    for (int s = 0; s < SLICES; s++) release_slice_ready[s] <= $urandom_range(99) < 70;
    if (rst_n && answer_queue.size() != 0 && answer_due[0] <= int'(cycle)) begin
      int n;
      n = answer_queue.pop_front();
      void'(answer_due.pop_front());
      result_valid <= 1'b1;
      result.id <= id_of(n);
      result.tag <= answer_completion.pop_front().tag;
      result.drop_flow <= pkt[n].drop_flow;
      result.drop_range <= pkt[n].drop_range;
    end else begin
      result_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Sources
      for (int s = 0; s <= SLICES; s++) begin
        bit taken;
        taken = (s == DIRECT) ? (direct_valid && direct_ready)
            : (slice_verdict_valid[s] && slice_verdict_ready[s]);
        if (taken) void'(source_queue[s].pop_front());
        source_taken[s] = taken;
      end

      // Counter pulses
      if (count_verdict_valid) action_counted[int'(count_verdict_action)]++;
      if (count_group_valid) group_counted[int'(count_group)]++;

      // Completions carry the verdict's action, and dropped for a direct drop
      if (completion_valid && completion_ready) begin
        int n;
        action_e action;
        n = number_of(completion.id);
        if (n >= PACKETS || pkt[n].completed) $fatal(1, "completion of packet %0d again", n);
        action = (pkt[n].source == DIRECT) ? pkt[n].direct.action : pkt[n].verdict.action;
        if (completion.action != action
            || completion.dropped != (pkt[n].source == DIRECT && pkt[n].direct.drop)) begin
          $fatal(1, "packet %0d: completion %p", n, completion);
        end
        pkt[n].completed = 1'b1;
        answer_queue.push_back(n);
        answer_due.push_back(int'(cycle) + 1 + $urandom_range(12));
        answer_completion.push_back(completion);
      end

      // Results to release
      for (int s = 0; s < SLICES; s++) begin
        if (release_slice_valid[s] && release_slice_ready[s]) begin
          int n;
          n = number_of(release_slice[s].id);
          if (pkt[n].out || pkt[n].source != s || pkt[n].drop_flow || pkt[n].drop_range) begin
            $fatal(1, "packet %0d left on slice port %0d", n, s);
          end
          if (release_slice[s].action != pkt[n].verdict.action
              || release_slice[s].matched != pkt[n].verdict.matched
              || release_slice[s].stat_group != pkt[n].verdict.stat_group) begin
            $fatal(1, "packet %0d: slice verdict fields", n);
          end
          pkt[n].out = 1'b1;
          outs++;
        end
      end
      if (release_direct_valid && release_direct_ready) begin
        int n;
        release_verdict_t expect_verdict;
        n = number_of(release_direct.id);
        if (pkt[n].out || (pkt[n].source != DIRECT && !pkt[n].drop_flow && !pkt[n].drop_range)) begin
          $fatal(1, "packet %0d left on the direct port", n);
        end
        if (pkt[n].source == DIRECT) begin
          expect_verdict = pkt[n].direct;
        end else begin
          expect_verdict = '0;
          expect_verdict.id = id_of(n);
          expect_verdict.status = STATUS_SCANNED;
          expect_verdict.action = pkt[n].verdict.action;
          expect_verdict.drop = (pkt[n].verdict.action == ACTION_DROP)
              || (pkt[n].verdict.action == ACTION_DROP_FLOW);
          expect_verdict.reason = expect_verdict.drop ? DROP_VERDICT : DROP_NONE;
        end
        if (expect_verdict.drop) begin
          own_drops++;
        end else if (pkt[n].drop_flow) begin
          expect_verdict.drop   = 1'b1;
          expect_verdict.reason = DROP_FLOW_FLAG;
          expect_verdict.action = ACTION_DROP_FLOW;
          flow_drops++;
        end else if (pkt[n].drop_range) begin
          expect_verdict.drop   = 1'b1;
          expect_verdict.reason = DROP_VERDICT;
          expect_verdict.action = ACTION_DROP;
          range_drops++;
        end
        if (release_direct !== expect_verdict) begin
          $fatal(1, "packet %0d: direct %p, expected %p", n, release_direct, expect_verdict);
        end
        pkt[n].out = 1'b1;
        outs++;
      end
    end
  end

  initial begin
    slice_verdict_valid = '0;
    foreach (slice_verdict[s]) slice_verdict[s] = '0;
    direct_valid = 1'b0;
    direct = '0;
    result_valid = 1'b0;
    result = '0;
    completion_ready = 1'b0;
    for (int n = 0; n < PACKETS; n++) make_packet(n);
    harness_release_reset(4);
    while (outs < PACKETS) @(posedge clk);
    repeat (20) @(posedge clk);
    if (action_counted != action_expected || group_counted != group_expected) begin
      $fatal(1, "verdict counts %p, expected %p", action_counted, action_expected);
    end
    if (flow_drops == 0 || range_drops == 0 || own_drops == 0) begin
      $fatal(1, "drops by flag %0d, by range %0d, own %0d", flow_drops, range_drops, own_drops);
    end
    $display("tb_completion: %0d verdicts in %0d cycles, %0d flag drops, %0d range drops", PACKETS,
             cycle, flow_drops, range_drops);
    $display("TEST PASSED");
    $finish;
  end

endmodule
