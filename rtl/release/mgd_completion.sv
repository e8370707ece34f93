// Completion path between the verdict sources and the release scheduler
//
// Slice verdicts and direct verdicts are taken one a cycle, round-robin, and
// sent to the flow tracker as completions. The tracker answers in completion
// order, so each answer meets its verdict at the head of a queue and goes on
// to release. A packet that the flow drops (drop-flow flag or dropped range)
// reaches release as a direct drop whatever its verdict said. Scan verdicts
// are counted here, so a packet that its flow drops still counts its own
// verdict.
module mgd_completion
  import mgd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // verdicts in
    input  logic             [      SLICES-1:0] slice_verdict_valid,
    output logic             [      SLICES-1:0] slice_verdict_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the event record is for the alert path
    input  verdict_t                            slice_verdict       [SLICES],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                direct_valid,
    output logic                                direct_ready,
    input  release_verdict_t                    direct,
    // flow tracker
    output logic                                completion_valid,
    input  logic                                completion_ready,
    output flow_completion_t                    completion,
    input  logic                                result_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // ID and tag are matched by the checker
    input  flow_result_t                        result,
    /* verilator lint_on UNUSEDSIGNAL */
    // verdicts out to release
    output logic             [      SLICES-1:0] release_slice_valid,
    input  logic             [      SLICES-1:0] release_slice_ready,
    output verdict_t                            release_slice       [SLICES],
    output logic                                release_direct_valid,
    input  logic                                release_direct_ready,
    output release_verdict_t                    release_direct,
    // counter pulses of scan verdicts
    output logic                                count_verdict_valid,
    output action_e                             count_verdict_action,
    output logic                                count_group_valid,
    output logic             [STAT_GROUP_W-1:0] count_group
);

  localparam int unsigned SOURCES = SLICES + 1;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned DIRECT_SOURCE = SLICES;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAG_W = $clog2(DEPTH);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SOURCE_W-1:0] source;
    pkt_id_t id;
    action_e action;
    logic matched;
    logic [STAT_GROUP_W-1:0] stat_group;
    release_verdict_t direct;
  } pending_t;

  typedef struct packed {
    pending_t verdict;
    logic drop_flow;
    logic drop_range;
  } answered_t;

  logic [SOURCES-1:0] request;
  logic [SOURCE_W-1:0] pointer_q;
  logic locked_q;
  logic [SOURCE_W-1:0] locked_source_q;
  logic found;
  logic [SOURCE_W-1:0] source;
  logic credit;
  logic take;
  pending_t picked;
  logic [TAG_W-1:0] tag_q;

  logic pending_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // an answer always finds its verdict, checked by the checker
  logic pending_valid;
  logic answered_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$bits(pending_t)-1:0] pending_out;
  pending_t pending_head;
  logic [COUNT_W-1:0] pending_count;
  answered_t answered_in;
  logic answered_valid;
  logic answered_take;
  logic [$bits(answered_t)-1:0] answered_out;
  answered_t answered_head;
  logic [COUNT_W-1:0] answered_count;
  logic head_direct;
  logic head_flow_dropped;

  // Round-robin choice of a verdict
  assign request = {direct_valid, slice_verdict_valid};

  always_comb begin
    found  = 1'b0;
    source = '0;
    for (int unsigned index = 0; index < SOURCES; index++) begin
      if (!found && request[index] && (SOURCE_W'(index) >= pointer_q)) begin
        found  = 1'b1;
        source = SOURCE_W'(index);
      end
    end
    for (int unsigned index = 0; index < SOURCES; index++) begin
      if (!found && request[index]) begin
        found  = 1'b1;
        source = SOURCE_W'(index);
      end
    end
    if (locked_q) begin
      source = locked_source_q;
    end
  end

  always_comb begin
    picked = '0;
    picked.tag = tag_q;
    picked.source = source;
    picked.id = direct.id;
    picked.action = direct.action;
    // The direct verdict goes into the queues only when it is the source,
    // so that a slice's entry holds no unknown bits
    if (32'(source) == DIRECT_SOURCE) begin
      picked.direct = direct;
    end
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      if (source == SOURCE_W'(slice)) begin
        picked.id = slice_verdict[slice].id;
        picked.action = slice_verdict[slice].action;
        picked.matched = slice_verdict[slice].matched;
        picked.stat_group = slice_verdict[slice].stat_group;
      end
    end
  end

  // A completion goes out only with room for its answer, because answers
  // come with no backpressure.
  assign credit = (32'(pending_count) + 32'(answered_count) < DEPTH) && pending_in_ready;
  assign completion_valid = found && credit;
  assign completion.id = picked.id;
  assign completion.action = picked.action;
  assign completion.dropped = (32'(source) == DIRECT_SOURCE) && direct.drop;
  assign completion.tag = FLOW_TAG_W'(tag_q);
  assign take = completion_valid && completion_ready;

  assign direct_ready = take && (32'(source) == DIRECT_SOURCE);
  always_comb begin
    slice_verdict_ready = '0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      slice_verdict_ready[slice] = take && (source == SOURCE_W'(slice));
    end
  end

  // A completion that waits keeps its source, because sources hold their
  // verdicts and a later one must not replace it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
      tag_q <= '0;
      locked_q <= 1'b0;
    end else begin
      locked_q <= completion_valid && !completion_ready;
      if (take) begin
        pointer_q <= (32'(source) == SOURCES - 1) ? '0 : source + 1'b1;
        tag_q <= tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_source_q <= '0;
    end else if (completion_valid) begin
      locked_source_q <= source;
    end
  end

  // Scan verdict counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_verdict_valid <= 1'b0;
      count_group_valid   <= 1'b0;
    end else begin
      count_verdict_valid <= take && (32'(source) != DIRECT_SOURCE);
      count_group_valid   <= take && (32'(source) != DIRECT_SOURCE) && picked.matched;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      count_verdict_action <= picked.action;
      count_group <= picked.stat_group;
    end
  end

  // Verdicts waiting for their answers
  mgd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(pending_t))
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(pending_in_ready),
      .in_data(picked),
      .out_valid(pending_valid),
      .out_ready(result_valid),
      .out_data(pending_out),
      .count(pending_count)
  );

  assign pending_head = pending_t'(pending_out);
  assign answered_in.verdict = pending_head;
  assign answered_in.drop_flow = result.drop_flow;
  assign answered_in.drop_range = result.drop_range;

  mgd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(answered_t))
  ) u_answered (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(result_valid),
      .in_ready(answered_in_ready),
      .in_data(answered_in),
      .out_valid(answered_valid),
      .out_ready(answered_take),
      .out_data(answered_out),
      .count(answered_count)
  );

  // To release, on the port of the verdict's source
  assign answered_head = answered_t'(answered_out);
  assign head_direct = 32'(answered_head.verdict.source) == DIRECT_SOURCE;
  assign head_flow_dropped = answered_head.drop_flow || answered_head.drop_range;

  always_comb begin
    release_slice_valid = '0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      release_slice[slice] = '0;
      release_slice[slice].id = answered_head.verdict.id;
      release_slice[slice].action = answered_head.verdict.action;
      release_slice[slice].matched = answered_head.verdict.matched;
      release_slice[slice].stat_group = answered_head.verdict.stat_group;
      release_slice_valid[slice] = answered_valid && !head_direct && !head_flow_dropped
          && (answered_head.verdict.source == SOURCE_W'(slice));
    end
  end

  // A flow drop keeps a drop of the packet's own, and otherwise drops it as
  // drop-flow (handed down the links) or for the range (not handed down).
  always_comb begin
    release_direct = answered_head.verdict.direct;
    if (!head_direct) begin
      release_direct.id = answered_head.verdict.id;
      release_direct.drop = (answered_head.verdict.action == ACTION_DROP)
          || (answered_head.verdict.action == ACTION_DROP_FLOW);
      release_direct.reason = release_direct.drop ? DROP_VERDICT : DROP_NONE;
      release_direct.status = STATUS_SCANNED;
      release_direct.action = answered_head.verdict.action;
      release_direct.cause = CAUSE_NONE;
    end
    if (head_flow_dropped && !release_direct.drop) begin
      release_direct.drop   = 1'b1;
      release_direct.reason = answered_head.drop_flow ? DROP_FLOW_FLAG : DROP_VERDICT;
      release_direct.action = answered_head.drop_flow ? ACTION_DROP_FLOW : ACTION_DROP;
    end
  end

  assign release_direct_valid = answered_valid && (head_direct || head_flow_dropped);
  assign answered_take = (release_direct_valid && release_direct_ready)
      || |(release_slice_valid & release_slice_ready);

endmodule
