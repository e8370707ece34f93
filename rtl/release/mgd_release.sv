// Release scheduler
//
// Links, verdicts and predecessor releases pass one at a time through a
// read-modify-write pipeline over descriptor tables indexed by head cell. A
// packet is released once its verdict is in and its linked predecessor
// (matched on head and generation) has gone. A release that finds its
// successor still without a verdict leaves a hand-off record at the
// successor's head, which the successor's verdict reads, so a linked packet
// takes two operations. Only a successor whose verdict is already in gets a
// third operation from the hand-off queue.
module mgd_release
  import mgd_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    output logic                             sweep_done,
    // links and direct verdicts from the dispatcher
    input  logic                             link_valid,
    output logic                             link_ready,
    input  release_link_t                    link,
    input  logic                             direct_valid,
    output logic                             direct_ready,
    input  release_verdict_t                 direct,
    // slice verdicts
    input  logic             [   SLICES-1:0] slice_verdict_valid,
    output logic             [   SLICES-1:0] slice_verdict_ready,
    input  verdict_t                         slice_verdict         [SLICES],
    // egress jobs and drops
    output logic                             egress_job_valid,
    input  logic                             egress_job_ready,
    output pkt_id_t                          egress_job_id,
    output logic             [PKT_LEN_W-1:0] egress_job_len,
    output egress_user_t                     egress_job_user,
    output logic                             drop_valid,
    input  logic                             drop_ready,
    output pkt_id_t                          drop_id,
    output logic             [PKT_LEN_W-1:0] drop_len,
    output drop_reason_e                     drop_reason,
    output logic                             release_notice_valid,
    output pkt_id_t                          release_notice_id,
    // counter pulses
    output logic                             count_flow_drop_valid,
    output logic                             count_overload_forward,
    output logic                             count_no_table_forward
);

  localparam int unsigned SOURCES = SLICES + 1;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned DIRECT_SOURCE = SLICES;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned EGRESS_COUNT_W = $clog2(CELLS + 1);

  typedef enum logic [1:0] {
    OP_LINK = 2'd0,
    OP_VERDICT = 2'd1,
    OP_PRED_GONE = 2'd2
  } op_kind_e;

  typedef struct packed {
    logic drop;
    drop_reason_e reason;
    egress_status_e status;
    logic drop_flow;
    unscanned_cause_e cause;
  } decision_t;

  // Descriptor of one head cell
  typedef struct packed {
    logic [PKT_GEN_W-1:0] gen;
    logic linked;
    logic waiting;
    logic verdict_in;
    decision_t decision;
    logic [CELL_W-1:0] pred_head;
    logic [PKT_LEN_W-1:0] len;
    logic [PORT_W-1:0] port;
  } entry_t;

  // Successor of a head cell, and whether its verdict is already in
  typedef struct packed {
    logic valid;
    logic verdict_in;
    pkt_id_t id;
  } successor_t;

  // Left at a successor's head when its predecessor goes
  typedef struct packed {
    logic valid;
    logic [PKT_GEN_W-1:0] gen;
    logic inherit;
  } handoff_t;

  typedef struct packed {
    op_kind_e kind;
    pkt_id_t id;
    pkt_id_t pred;
    logic pred_valid;
    logic [PKT_LEN_W-1:0] len;
    logic [PORT_W-1:0] port;
    decision_t decision;
    logic inherit;
  } op_t;

  typedef struct packed {
    pkt_id_t id;
    logic inherit;
  } pred_gone_t;

  typedef struct packed {
    egress_user_t user;
    logic [PKT_LEN_W-1:0] len;
    pkt_id_t id;
  } egress_job_t;

  typedef struct packed {
    drop_reason_e reason;
    logic [PKT_LEN_W-1:0] len;
    pkt_id_t id;
  } drop_job_t;

  // Reset sweep
  logic sweep_done_q;
  logic [CELL_W-1:0] sweep_index_q;

  // Operation choice
  logic [SOURCES-1:0] verdict_request;
  logic [SOURCE_W-1:0] verdict_pointer_q;
  logic verdict_pending;
  logic verdict_found;
  logic [SOURCE_W-1:0] verdict_source;
  logic prefer_verdict_q;
  logic credit_ok;
  logic external_ok;
  logic take_pred_gone;
  logic take_link;
  logic take_verdict;
  logic take_any;
  op_t op_s0;
  logic [CELL_W-1:0] read_head_s0;
  decision_t slice_decision[SLICES];
  decision_t direct_decision;
  pkt_id_t chosen_id;
  decision_t chosen_decision;

  // Pipeline
  logic op_valid_s1;
  op_t op_s1;
  logic [CELL_W-1:0] read_head_s1;
  entry_t entry_read_s1;
  successor_t successor_read_s1;
  handoff_t handoff_read_s1;
  entry_t entry_s1;
  successor_t successor_s1;
  handoff_t handoff_s1;
  logic handed_off_s1;
  logic entry_write_en;
  logic [CELL_W-1:0] entry_write_head;
  entry_t entry_write_data;
  logic successor_write_en;
  logic [CELL_W-1:0] successor_write_head;
  successor_t successor_write_data;
  logic handoff_write_en;
  logic [CELL_W-1:0] handoff_write_head;
  handoff_t handoff_write_data;
  logic entry_bypass_q;
  logic [CELL_W-1:0] entry_bypass_head_q;
  entry_t entry_bypass_data_q;
  logic successor_bypass_q;
  logic [CELL_W-1:0] successor_bypass_head_q;
  successor_t successor_bypass_data_q;
  logic handoff_bypass_q;
  logic [CELL_W-1:0] handoff_bypass_head_q;
  handoff_t handoff_bypass_data_q;

  // Release
  logic release_en;
  pkt_id_t release_id;
  decision_t release_decision;
  logic release_inherit;
  logic release_drop;
  logic release_hand_down;
  logic [PKT_LEN_W-1:0] release_len;
  logic [PORT_W-1:0] release_port;

  // Queues
  pred_gone_t gone_in;
  pred_gone_t gone_out;
  logic gone_in_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // queue room is counted at entry, checked by the checker
  logic gone_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic gone_out_valid;
  logic [QUEUE_COUNT_W-1:0] gone_count;
  egress_job_t egress_in;
  egress_job_t egress_out;
  /* verilator lint_off UNUSEDSIGNAL */  // queue room is counted at entry, checked by the checker
  logic egress_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EGRESS_COUNT_W-1:0] egress_count;
  drop_job_t drop_in;
  drop_job_t drop_out;
  /* verilator lint_off UNUSEDSIGNAL */  // queue room is counted at entry, checked by the checker
  logic drop_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUE_COUNT_W-1:0] drop_count;

  // The sweep clears every descriptor after reset, one a cycle, and no
  // operation enters until it is done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done_q  <= 1'b0;
      sweep_index_q <= '0;
    end else if (!sweep_done_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == CELL_W'(CELLS - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  assign sweep_done = sweep_done_q;

  // Verdict decisions
  always_comb begin
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      slice_decision[slice].drop = (slice_verdict[slice].action == ACTION_DROP)
          || (slice_verdict[slice].action == ACTION_DROP_FLOW);
      slice_decision[slice].reason = slice_decision[slice].drop ? DROP_VERDICT : DROP_NONE;
      slice_decision[slice].status = (slice_verdict[slice].action == ACTION_ALERT)
          ? STATUS_ALERTED : STATUS_SCANNED;
      slice_decision[slice].drop_flow = (slice_verdict[slice].action == ACTION_DROP_FLOW);
      slice_decision[slice].cause = CAUSE_NONE;
    end
    direct_decision.drop = direct.drop;
    direct_decision.reason = direct.reason;
    direct_decision.status = direct.status;
    direct_decision.drop_flow = direct.drop
        && ((direct.action == ACTION_DROP_FLOW) || (direct.reason == DROP_FLOW_FLAG));
    direct_decision.cause = direct.cause;
  end

  // Operation choice: queued predecessor releases first, then links, except
  // that a verdict goes first in the cycle after a link so that a steady link
  // stream cannot starve verdicts. Verdicts are taken round-robin. An operation
  // enters only when the queues it may fill have room for it and for the one
  // ahead of it, so the pipeline never stalls. The egress queue has an entry
  // per buffer cell, so its term never holds back an operation.
  assign credit_ok = sweep_done_q
      && ((EGRESS_COUNT_W + 1)'(egress_count) + (EGRESS_COUNT_W + 1)'(op_valid_s1)
          < (EGRESS_COUNT_W + 1)'(CELLS))
      && ((QUEUE_COUNT_W + 1)'(drop_count) + (QUEUE_COUNT_W + 1)'(op_valid_s1)
          < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH));
  assign external_ok = credit_ok && !gone_out_valid
      && ((QUEUE_COUNT_W + 1)'(gone_count) + (QUEUE_COUNT_W + 1)'(op_valid_s1)
          < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH));

  assign verdict_request = {direct_valid, slice_verdict_valid};

  always_comb begin
    verdict_found  = 1'b0;
    verdict_source = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (!verdict_found && verdict_request[source]
          && (SOURCE_W'(source) >= verdict_pointer_q)) begin
        verdict_found  = 1'b1;
        verdict_source = SOURCE_W'(source);
      end
    end
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (!verdict_found && verdict_request[source]) begin
        verdict_found  = 1'b1;
        verdict_source = SOURCE_W'(source);
      end
    end
  end

  // Chosen slice verdict
  always_comb begin
    chosen_id = slice_verdict[0].id;
    chosen_decision = slice_decision[0];
    for (int unsigned slice = 1; slice < SLICES; slice++) begin
      if (verdict_source == SOURCE_W'(slice)) begin
        chosen_id = slice_verdict[slice].id;
        chosen_decision = slice_decision[slice];
      end
    end
  end

  assign take_pred_gone = credit_ok && gone_out_valid;
  assign verdict_pending = |verdict_request;
  assign take_link = external_ok && link_valid && (!verdict_pending || !prefer_verdict_q);
  assign take_verdict = external_ok && verdict_pending && (!link_valid || prefer_verdict_q);
  assign take_any = take_pred_gone || take_link || take_verdict;

  assign link_ready = take_link;
  assign direct_ready = take_verdict && (32'(verdict_source) == DIRECT_SOURCE);
  always_comb begin
    slice_verdict_ready = '0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      slice_verdict_ready[slice] = take_verdict && (32'(verdict_source) == slice);
    end
  end

  always_comb begin
    op_s0 = '0;
    if (take_pred_gone) begin
      op_s0.kind = OP_PRED_GONE;
      op_s0.id = gone_out.id;
      op_s0.inherit = gone_out.inherit;
    end else if (take_link) begin
      op_s0.kind = OP_LINK;
      op_s0.id = link.id;
      // A link without a predecessor reads its tables at cell 0 and ignores
      // the words, so that the RAMs are never read at an unknown address
      op_s0.pred = link.pred_valid ? link.pred : '0;
      op_s0.pred_valid = link.pred_valid;
      op_s0.len = link.pkt_len;
      op_s0.port = link.port;
    end else begin
      op_s0.kind = OP_VERDICT;
      if (32'(verdict_source) == DIRECT_SOURCE) begin
        op_s0.id = direct.id;
        op_s0.decision = direct_decision;
      end else begin
        op_s0.id = chosen_id;
        op_s0.decision = chosen_decision;
      end
    end
  end

  assign read_head_s0 = (op_s0.kind == OP_LINK) ? op_s0.pred.head : op_s0.id.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_pointer_q <= '0;
      prefer_verdict_q <= 1'b0;
      op_valid_s1 <= 1'b0;
    end else begin
      if (take_verdict) begin
        verdict_pointer_q <= (32'(verdict_source) == SOURCES - 1) ? '0 : verdict_source + 1'b1;
      end
      prefer_verdict_q <= take_link;
      op_valid_s1 <= take_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1 <= '0;
    end else if (take_any) begin
      op_s1 <= op_s0;
    end
  end

  // Descriptor, successor and hand-off tables
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(entry_t))
  ) u_entry_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(take_any),
      .read_addr(read_head_s0),
      .read_data(entry_read_s1),
      .write_en(entry_write_en),
      .write_addr(entry_write_head),
      .write_data(entry_write_data)
  );

  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(successor_t))
  ) u_successor_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(take_any),
      .read_addr(read_head_s0),
      .read_data(successor_read_s1),
      .write_en(successor_write_en),
      .write_addr(successor_write_head),
      .write_data(successor_write_data)
  );

  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(handoff_t))
  ) u_handoff_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(take_any),
      .read_addr(read_head_s0),
      .read_data(handoff_read_s1),
      .write_en(handoff_write_en),
      .write_addr(handoff_write_head),
      .write_data(handoff_write_data)
  );

  // A read in the cycle of a write to the same head returns the old value,
  // so the last cycle's writes are kept and forwarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_bypass_q <= 1'b0;
      successor_bypass_q <= 1'b0;
      handoff_bypass_q <= 1'b0;
    end else begin
      entry_bypass_q <= entry_write_en;
      successor_bypass_q <= successor_write_en;
      handoff_bypass_q <= handoff_write_en;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write_en) begin
      entry_bypass_head_q <= entry_write_head;
      entry_bypass_data_q <= entry_write_data;
    end
    if (successor_write_en) begin
      successor_bypass_head_q <= successor_write_head;
      successor_bypass_data_q <= successor_write_data;
    end
    if (handoff_write_en) begin
      handoff_bypass_head_q <= handoff_write_head;
      handoff_bypass_data_q <= handoff_write_data;
    end
  end

  assign read_head_s1 = (op_s1.kind == OP_LINK) ? op_s1.pred.head : op_s1.id.head;
  assign entry_s1 = (entry_bypass_q && (entry_bypass_head_q == read_head_s1))
      ? entry_bypass_data_q : entry_read_s1;
  assign successor_s1 = (successor_bypass_q && (successor_bypass_head_q == read_head_s1))
      ? successor_bypass_data_q : successor_read_s1;
  assign handoff_s1 = (handoff_bypass_q && (handoff_bypass_head_q == read_head_s1))
      ? handoff_bypass_data_q : handoff_read_s1;
  assign handed_off_s1 = handoff_s1.valid && (handoff_s1.gen == op_s1.id.gen);

  // Operation
  always_comb begin
    entry_write_en = 1'b0;
    entry_write_head = op_s1.id.head;
    entry_write_data = entry_s1;
    successor_write_en = 1'b0;
    successor_write_head = op_s1.id.head;
    successor_write_data = '0;
    handoff_write_en = 1'b0;
    handoff_write_head = op_s1.id.head;
    handoff_write_data = '0;
    release_en = 1'b0;
    release_decision = entry_s1.decision;
    release_inherit = op_s1.inherit;

    if (!sweep_done_q) begin
      entry_write_en = 1'b1;
      entry_write_head = sweep_index_q;
      entry_write_data = '0;
      successor_write_en = 1'b1;
      successor_write_head = sweep_index_q;
      handoff_write_en = 1'b1;
      handoff_write_head = sweep_index_q;
    end else if (op_valid_s1) begin
      unique case (op_s1.kind)
        // A new packet clears any hand-off left by the last packet of its head
        OP_LINK: begin
          entry_write_en = 1'b1;
          entry_write_data = '0;
          entry_write_data.gen = op_s1.id.gen;
          entry_write_data.linked = 1'b1;
          entry_write_data.pred_head = op_s1.pred.head;
          entry_write_data.len = op_s1.len;
          entry_write_data.port = op_s1.port;
          handoff_write_en = 1'b1;
          if (op_s1.pred_valid && entry_s1.linked && (entry_s1.gen == op_s1.pred.gen)) begin
            entry_write_data.waiting = 1'b1;
            successor_write_en = 1'b1;
            successor_write_head = op_s1.pred.head;
            successor_write_data.valid = 1'b1;
            successor_write_data.id = op_s1.id;
          end
        end
        // A waiting packet marks itself in its predecessor's successor
        // record, which it rewrites whole because it is that successor.
        OP_VERDICT: begin
          entry_write_en = 1'b1;
          if (entry_s1.waiting && !handed_off_s1) begin
            entry_write_data.verdict_in = 1'b1;
            entry_write_data.decision = op_s1.decision;
            successor_write_en = 1'b1;
            successor_write_head = entry_s1.pred_head;
            successor_write_data.valid = 1'b1;
            successor_write_data.verdict_in = 1'b1;
            successor_write_data.id = op_s1.id;
          end else begin
            release_en = 1'b1;
            release_decision = op_s1.decision;
            release_inherit = handed_off_s1 && handoff_s1.inherit;
          end
        end
        default: begin
          entry_write_en = 1'b1;
          release_en = 1'b1;
        end
      endcase
    end

    // Release: the head is cleared, and the successor gets a hand-off record
    // or, when its verdict is already in, an operation of its own.
    if (release_en) begin
      entry_write_data = entry_s1;
      entry_write_data.linked = 1'b0;
      successor_write_en = 1'b1;
      if (successor_s1.valid && !successor_s1.verdict_in) begin
        handoff_write_en = 1'b1;
        handoff_write_head = successor_s1.id.head;
        handoff_write_data.valid = 1'b1;
        handoff_write_data.gen = successor_s1.id.gen;
        handoff_write_data.inherit = release_hand_down;
      end
    end
  end

  // Release of the packet in the operation
  assign release_id.head = op_s1.id.head;
  assign release_id.gen = entry_s1.gen;
  assign release_len = entry_s1.len;
  assign release_port = entry_s1.port;
  assign release_drop = release_decision.drop || release_inherit;
  assign release_hand_down = release_decision.drop_flow || release_inherit;

  assign gone_in_valid = release_en && successor_s1.valid && successor_s1.verdict_in;
  assign gone_in.id = successor_s1.id;
  assign gone_in.inherit = release_hand_down;

  mgd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(pred_gone_t))
  ) u_gone_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gone_in_valid),
      .in_ready(gone_in_ready),
      .in_data(gone_in),
      .out_valid(gone_out_valid),
      .out_ready(take_pred_gone),
      .out_data(gone_out),
      .count(gone_count)
  );

  // Egress and drop queues
  assign egress_in.id = release_id;
  assign egress_in.len = release_len;
  assign egress_in.user.status = release_decision.status;
  assign egress_in.user.port = release_port;

  // Released packets wait here while egress is held off, so a held egress
  // never stops links and verdicts.
  mgd_egress_queue #(
      .DEPTH(CELLS),
      .WIDTH($bits(egress_job_t))
  ) u_egress_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_en && !release_drop),
      .in_ready(egress_in_ready),
      .in_data(egress_in),
      .out_valid(egress_job_valid),
      .out_ready(egress_job_ready),
      .out_data(egress_out),
      .count(egress_count)
  );

  assign egress_job_id = egress_out.id;
  assign egress_job_len = egress_out.len;
  assign egress_job_user = egress_out.user;

  assign drop_in.id = release_id;
  assign drop_in.len = release_len;
  assign drop_in.reason = release_decision.drop ? release_decision.reason : DROP_FLOW_FLAG;

  mgd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(drop_job_t))
  ) u_drop_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_en && release_drop),
      .in_ready(drop_in_ready),
      .in_data(drop_in),
      .out_valid(drop_valid),
      .out_ready(drop_ready),
      .out_data(drop_out),
      .count(drop_count)
  );

  assign drop_id = drop_out.id;
  assign drop_len = drop_out.len;
  assign drop_reason = drop_out.reason;

  // Release notice and counter pulses. A packet that the scan policy left
  // unscanned at arrival is counted as forwarded only here, after its flow
  // has had its last chance to drop it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_notice_valid   <= 1'b0;
      count_flow_drop_valid  <= 1'b0;
      count_overload_forward <= 1'b0;
      count_no_table_forward <= 1'b0;
    end else begin
      release_notice_valid <= release_en;
      count_flow_drop_valid <= release_en && release_inherit && !release_decision.drop;
      count_overload_forward <= release_en && !release_drop
          && (release_decision.cause == CAUSE_OVERLOAD);
      count_no_table_forward <= release_en && !release_drop
          && (release_decision.cause == CAUSE_NO_TABLE);
    end
  end

  always_ff @(posedge clk) begin
    if (release_en) begin
      release_notice_id <= release_id;
    end
  end

endmodule
