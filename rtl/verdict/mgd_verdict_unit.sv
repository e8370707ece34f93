// Rule and verdict unit of one engine slice. Every event of a scan cycle is
// qualified in parallel against its rule and the packet's protocol and
// port-group mask, then a pipelined tree reduces the cycle to its strongest
// qualifying event, its first qualifying events in scan order and its counts,
// and a single fold stage merges that into the packet's running verdict. The
// verdict leaves VERDICT_LATENCY cycles after the packet's last scan cycle.
module mgd_verdict_unit
  import mgd_pkg::*;
  import mgd_verdict_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                scan_valid,
    input  logic                                scan_first,
    input  logic                                scan_last,
    /* verilator lint_off UNUSEDSIGNAL */  // the payload length is not needed here
    input  scan_packet_t                        scan_packet,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_event_t  [EVENTS_PER_CYCLE-1:0] scan_events,
    input  port_range_t                         port_ranges             [EPOCHS][PORT_RANGES],
    output logic                                verdict_valid,
    output verdict_t                            verdict,
    output logic                                verdict_unrecorded_valid,
    output logic         [   EVENT_COUNT_W-1:0] verdict_unrecorded
);

  localparam int unsigned GROUPS = (EVENTS_PER_CYCLE + GROUP_EVENTS - 1) / GROUP_EVENTS;
  localparam int unsigned LEAVES = 1 << $clog2(GROUPS);
  localparam int unsigned TREE_LEVELS = $clog2(LEAVES);
  localparam int unsigned CYCLE_COUNT_W = $clog2(EVENTS_PER_CYCLE + 1);
  /* verilator lint_off UNUSEDPARAM */  // read by the bound checker and the slice
  localparam int unsigned VERDICT_LATENCY = TREE_LEVELS + 5;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    event_t evt;
    logic [PRIORITY_W-1:0] prio;
    action_e action;
    logic [STAT_GROUP_W-1:0] stat_group;
  } scored_event_t;

  // Packet fields that travel to the verdict
  typedef struct packed {
    pkt_id_t id;
    logic epoch;
    logic [IMAGE_GEN_W-1:0] image_gen;
    logic carry_mismatch;
  } packet_tag_t;

  // Input register
  logic in_valid_s1;
  logic in_first_s1;
  logic in_last_s1;
  packet_tag_t packet_s1;
  logic [1:0] packet_protocols_s1;
  lane_event_t [EVENTS_PER_CYCLE-1:0] events_s1;
  logic [PORT_RANGES-1:0] range_hit_s1;
  logic [PORT_GROUP_W-1:0] range_group_s1[PORT_RANGES];
  logic take_packet;

  assign take_packet = scan_valid && scan_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
      in_first_s1 <= 1'b0;
      in_last_s1  <= 1'b0;
    end else begin
      in_valid_s1 <= scan_valid;
      in_first_s1 <= take_packet;
      in_last_s1  <= scan_valid && scan_last;
    end
  end

  logic [EVENTS_PER_CYCLE-1:0] event_valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_s1 <= '0;
    end else if (scan_valid) begin
      for (int i = 0; i < EVENTS_PER_CYCLE; i++) begin
        event_valid_s1[i] <= scan_events[i].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_packet) begin
      packet_s1.id <= scan_packet.id;
      packet_s1.epoch <= scan_packet.epoch;
      packet_s1.image_gen <= scan_packet.image_gen;
      packet_s1.carry_mismatch <= scan_packet.carry_mismatch;
      packet_protocols_s1 <= scan_packet.protocols;
    end
    if (scan_valid) begin
      events_s1 <= scan_events;
    end
  end

  // Port ranges of the packet's epoch against both ports
  for (genvar r = 0; r < PORT_RANGES; r++) begin : g_range
    port_range_t range;
    logic source_in;
    logic destination_in;

    assign range = port_ranges[scan_packet.epoch][r];
    assign source_in = (range.lo <= scan_packet.src_port) && (scan_packet.src_port <= range.hi);
    assign destination_in = (range.lo <= scan_packet.dst_port) &&
        (scan_packet.dst_port <= range.hi);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        range_hit_s1[r] <= 1'b0;
      end else if (take_packet) begin
        range_hit_s1[r] <= range.valid && (source_in || destination_in);
      end
    end

    always_ff @(posedge clk) begin
      if (take_packet) begin
        range_group_s1[r] <= range.group;
      end
    end
  end

  // Packet port-group mask
  logic [PORT_GROUPS-1:0] port_mask_s1;

  always_comb begin
    port_mask_s1 = '0;
    for (int r = 0; r < PORT_RANGES; r++) begin
      if (range_hit_s1[r]) begin
        port_mask_s1[range_group_s1[r]] = 1'b1;
      end
    end
  end

  // Event qualification
  logic [EVENTS_PER_CYCLE-1:0] occurs_s1;
  logic [EVENTS_PER_CYCLE-1:0] qualifies_s1;

  for (genvar i = 0; i < EVENTS_PER_CYCLE; i++) begin : g_qualify
    logic [PKT_LEN_W-1:0] end_min;
    logic [PKT_LEN_W-1:0] end_max;
    logic [PKT_LEN_W-1:0] end_offset;
    logic window_open;
    logic window_hit;
    logic protocol_hit;
    logic port_hit;

    assign end_min = events_s1[i].rule.end_min;
    assign end_max = events_s1[i].rule.end_max;
    assign end_offset = events_s1[i].evt.end_offset;
    assign window_open = (end_min == '0) && (end_max == '0);
    assign window_hit = (end_min <= end_offset) && (end_offset <= end_max);
    assign protocol_hit = |(events_s1[i].rule.protocols & packet_protocols_s1);
    assign port_hit = (events_s1[i].rule.port_groups == '0) ||
        (|(events_s1[i].rule.port_groups & port_mask_s1));
    assign occurs_s1[i] = in_valid_s1 && event_valid_s1[i];
    assign qualifies_s1[i] = occurs_s1[i] && protocol_hit && port_hit && (window_open || window_hit);
  end

  // Qualified events
  logic in_valid_s2;
  logic in_first_s2;
  logic in_last_s2;
  packet_tag_t packet_s2;
  logic [EVENTS_PER_CYCLE-1:0] occurs_s2;
  logic [EVENTS_PER_CYCLE-1:0] qualifies_s2;
  scored_event_t scored_s2[EVENTS_PER_CYCLE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s2 <= 1'b0;
      in_first_s2 <= 1'b0;
      in_last_s2  <= 1'b0;
    end else begin
      in_valid_s2 <= in_valid_s1;
      in_first_s2 <= in_first_s1;
      in_last_s2  <= in_last_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occurs_s2    <= '0;
      qualifies_s2 <= '0;
    end else if (in_valid_s1) begin
      occurs_s2    <= occurs_s1;
      qualifies_s2 <= qualifies_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_first_s1) begin
      packet_s2 <= packet_s1;
    end
    if (in_valid_s1) begin
      for (int i = 0; i < EVENTS_PER_CYCLE; i++) begin
        scored_s2[i].evt        <= events_s1[i].evt;
        scored_s2[i].prio       <= events_s1[i].rule.prio;
        scored_s2[i].action     <= events_s1[i].rule.action;
        scored_s2[i].stat_group <= events_s1[i].rule.stat_group;
      end
    end
  end

  // Groups of eight: compaction, strongest event and counts
  event_list_t group_list_s3[LEAVES];
  candidate_t group_best_s3[LEAVES];
  logic [CYCLE_COUNT_W-1:0] group_occurrences_s3[LEAVES];
  logic [CYCLE_COUNT_W-1:0] group_qualifying_s3[LEAVES];

  for (genvar g = 0; g < LEAVES; g++) begin : g_group
    event_list_t list;
    candidate_t best;
    logic [CYCLE_COUNT_W-1:0] occurrences;
    logic [CYCLE_COUNT_W-1:0] qualifying;

    candidate_t member[GROUP_EVENTS];
    event_t member_event[GROUP_EVENTS];
    logic [GROUP_EVENTS-1:0] member_qualifies;
    logic [GROUP_EVENTS-1:0] member_occurs;
    logic [GROUP_EVENTS-1:0] member_wins;

    for (genvar k = 0; k < GROUP_EVENTS; k++) begin : g_member
      localparam int unsigned INDEX = g * GROUP_EVENTS + k;

      if (INDEX < EVENTS_PER_CYCLE) begin : g_slot
        assign member_qualifies[k] = qualifies_s2[INDEX];
        assign member_occurs[k] = occurs_s2[INDEX];
        assign member_event[k] = scored_s2[INDEX].evt;
        assign member[k] = '{
                valid: 1'b1,
                prio: scored_s2[INDEX].prio,
                action: scored_s2[INDEX].action,
                sig: scored_s2[INDEX].evt.sig,
                stat_group: scored_s2[INDEX].stat_group
            };
      end else begin : g_pad
        assign member_qualifies[k] = 1'b0;
        assign member_occurs[k] = 1'b0;
        assign member_event[k] = '0;
        assign member[k] = '0;
      end
    end

    // Strongest member: all pairs compared at once, earlier wins a tie
    always_comb begin
      for (int k = 0; k < GROUP_EVENTS; k++) begin
        member_wins[k] = member_qualifies[k];
        for (int j = 0; j < GROUP_EVENTS; j++) begin
          if (j < k && member_qualifies[j] &&
              {member[j].prio, member[j].action} >= {member[k].prio, member[k].action}) begin
            member_wins[k] = 1'b0;
          end
          if (j > k && member_qualifies[j] &&
              {member[j].prio, member[j].action} > {member[k].prio, member[k].action}) begin
            member_wins[k] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      best = '0;
      for (int k = 0; k < GROUP_EVENTS; k++) begin
        if (member_wins[k]) begin
          best = best | member[k];
        end
      end
    end

    // Compaction: each qualifying member goes to the slot its rank names
    always_comb begin
      logic [GROUP_COUNT_W-1:0] rank;
      list = '0;
      for (int k = 0; k < GROUP_EVENTS; k++) begin
        rank = '0;
        for (int j = 0; j < k; j++) begin
          rank = rank + GROUP_COUNT_W'(member_qualifies[j]);
        end
        if (member_qualifies[k]) begin
          list.events[rank] = member_event[k];
        end
      end
      list.count = RECORD_COUNT_W'($countones(member_qualifies));
    end

    assign occurrences = CYCLE_COUNT_W'($countones(member_occurs));
    assign qualifying  = CYCLE_COUNT_W'($countones(member_qualifies));

    always_ff @(posedge clk) begin
      if (in_valid_s2) begin
        group_list_s3[g]        <= list;
        group_best_s3[g]        <= best;
        group_occurrences_s3[g] <= occurrences;
        group_qualifying_s3[g]  <= qualifying;
      end
    end
  end

  logic in_valid_s3;
  logic in_first_s3;
  logic in_last_s3;
  packet_tag_t packet_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s3 <= 1'b0;
      in_first_s3 <= 1'b0;
      in_last_s3  <= 1'b0;
    end else begin
      in_valid_s3 <= in_valid_s2;
      in_first_s3 <= in_first_s2;
      in_last_s3  <= in_last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (in_first_s2) begin
      packet_s3 <= packet_s2;
    end
  end

  // Cycle reduction
  logic cycle_valid;
  event_list_t cycle_list;
  candidate_t cycle_best;
  logic [CYCLE_COUNT_W-1:0] cycle_occurrences;
  logic [CYCLE_COUNT_W-1:0] cycle_qualifying;

  mgd_verdict_tree #(
      .LEAVES (LEAVES),
      .COUNT_W(CYCLE_COUNT_W)
  ) u_tree (
      .clk             (clk),
      .rst_n           (rst_n),
      .leaf_valid      (in_valid_s3),
      .leaf_list       (group_list_s3),
      .leaf_best       (group_best_s3),
      .leaf_occurrences(group_occurrences_s3),
      .leaf_qualifying (group_qualifying_s3),
      .root_valid      (cycle_valid),
      .root_list       (cycle_list),
      .root_best       (cycle_best),
      .root_occurrences(cycle_occurrences),
      .root_qualifying (cycle_qualifying)
  );

  // Packet framing alongside the tree
  logic tree_first_q[TREE_LEVELS+1];
  logic tree_last_q[TREE_LEVELS+1];
  packet_tag_t tree_packet_q[TREE_LEVELS+1];

  assign tree_first_q[0]  = in_first_s3;
  assign tree_last_q[0]   = in_last_s3;
  assign tree_packet_q[0] = packet_s3;

  for (genvar d = 0; d < TREE_LEVELS; d++) begin : g_tree_framing
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_first_q[d+1] <= 1'b0;
        tree_last_q[d+1]  <= 1'b0;
      end else begin
        tree_first_q[d+1] <= tree_first_q[d];
        tree_last_q[d+1]  <= tree_last_q[d];
      end
    end

    always_ff @(posedge clk) begin
      if (tree_first_q[d]) begin
        tree_packet_q[d+1] <= tree_packet_q[d];
      end
    end
  end

  // Running verdict of the packet
  logic fold_first;
  logic fold_last;
  event_list_t record_q;
  candidate_t best_q;
  logic [EVENT_COUNT_W-1:0] occurrences_q;
  logic [EVENT_COUNT_W-1:0] qualifying_q;
  event_list_t record_next;
  candidate_t best_next;
  logic [EVENT_COUNT_W-1:0] occurrences_next;
  logic [EVENT_COUNT_W-1:0] qualifying_next;

  assign fold_first = tree_first_q[TREE_LEVELS];
  assign fold_last = tree_last_q[TREE_LEVELS];

  assign record_next = append(fold_first ? '0 : record_q, cycle_list);
  assign best_next = stronger(fold_first ? '0 : best_q, cycle_best);
  assign occurrences_next = (fold_first ? '0 : occurrences_q) + EVENT_COUNT_W'(cycle_occurrences);
  assign qualifying_next = (fold_first ? '0 : qualifying_q) + EVENT_COUNT_W'(cycle_qualifying);

  always_ff @(posedge clk) begin
    if (cycle_valid) begin
      record_q      <= record_next;
      best_q        <= best_next;
      occurrences_q <= occurrences_next;
      qualifying_q  <= qualifying_next;
    end
  end

  logic final_valid_q;
  packet_tag_t final_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= 1'b0;
    end else begin
      final_valid_q <= cycle_valid && fold_last;
    end
  end

  always_ff @(posedge clk) begin
    if (cycle_valid && fold_last) begin
      final_packet_q <= tree_packet_q[TREE_LEVELS];
    end
  end

  // Verdict out
  verdict_t verdict_next;

  always_comb begin
    verdict_next                = '0;
    verdict_next.id             = final_packet_q.id;
    verdict_next.action         = best_q.valid ? best_q.action : ACTION_PASS;
    verdict_next.matched        = best_q.valid;
    verdict_next.prio           = best_q.valid ? best_q.prio : '0;
    verdict_next.deciding_sig   = best_q.valid ? best_q.sig : '0;
    verdict_next.stat_group     = best_q.valid ? best_q.stat_group : '0;
    verdict_next.occurrences    = occurrences_q;
    verdict_next.qualifying     = qualifying_q;
    verdict_next.recorded       = record_q.count;
    verdict_next.events         = record_q.events;
    verdict_next.carry_mismatch = final_packet_q.carry_mismatch;
    verdict_next.epoch          = final_packet_q.epoch;
    verdict_next.image_gen      = final_packet_q.image_gen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid <= 1'b0;
      verdict_unrecorded_valid <= 1'b0;
    end else begin
      verdict_valid <= final_valid_q;
      verdict_unrecorded_valid <= final_valid_q && (qualifying_q != EVENT_COUNT_W'(record_q.count));
    end
  end

  always_ff @(posedge clk) begin
    if (final_valid_q) begin
      verdict <= verdict_next;
      verdict_unrecorded <= qualifying_q - EVENT_COUNT_W'(record_q.count);
    end
  end

endmodule
