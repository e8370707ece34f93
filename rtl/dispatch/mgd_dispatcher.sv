// Dispatcher: decides each packet's fate from its class and the policy
// registers, and hands scanned packets to the engine slices oldest first
//
// A taken descriptor is decided at once and waits in a small queue for its
// release link. The packet moves on only when the link is accepted, into the
// direct-verdict queue or onto the ready list, so its link always reaches
// release before its verdict or job. Jobs bind late: the oldest ready packet
// goes to the least-loaded slice whose input queue has room.
module mgd_dispatcher
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           desc_valid,
    output logic                           desc_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // addresses, flags and timestamp are for flows and alerts
    input  pkt_desc_t                      desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           scan_enable,
    input  logic                           fail_closed,
    input  logic             [CLASSES-1:0] class_drop,
    input  logic             [   CELL_W:0] overload_threshold,
    input  logic             [   CELL_W:0] buffer_cells_used,
    input  logic                           image_valid,
    output logic             [ SLICES-1:0] job_valid,
    input  logic             [ SLICES-1:0] job_ready,
    output scan_job_t                      job,
    input  logic             [ SLICES-1:0] slice_done,
    output logic                           link_valid,
    input  logic                           link_ready,
    output release_link_t                  link,
    output logic                           direct_valid,
    input  logic                           direct_ready,
    output release_verdict_t               direct,
    output logic                           count_class_valid,
    output pkt_class_e                     count_class,
    output logic                           count_mac_error_valid,
    output logic             [ PORT_W-1:0] count_mac_error_port,
    output logic                           count_overload_forward,
    output logic                           count_overload_drop,
    output logic                           count_no_table_forward,
    output logic                           count_no_table_drop,
    output logic                           count_class_drop
);

  localparam int unsigned PENDING_DEPTH = 2;
  localparam int unsigned PENDING_W = $bits(pending_t);
  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned DIRECT_DEPTH = 2;
  localparam int unsigned DIRECT_W = $bits(release_verdict_t);
  localparam int unsigned DIRECT_COUNT_W = $clog2(DIRECT_DEPTH + 1);

  typedef enum logic [1:0] {
    FATE_SCAN,
    FATE_FORWARD,
    FATE_DROP
  } fate_e;

  // Decision
  logic desc_take;
  logic scanned_class;
  logic class_drop_bit;
  logic overloaded;
  fate_e decide_fate;
  drop_reason_e decide_reason;
  pending_t decide_pending;
  logic decide_no_table;
  logic decide_overload;

  // Link and queues
  logic pending_valid;
  logic [PENDING_W-1:0] pending_out;
  pending_t pending_head;
  logic link_take;
  logic direct_in_ready;
  logic [DIRECT_W-1:0] direct_out;

  /* verilator lint_off UNUSEDSIGNAL */  // occupancies, watched by the checker
  logic [PENDING_COUNT_W-1:0] pending_count;
  logic [DIRECT_COUNT_W-1:0] direct_count;
  logic [LIST_COUNT_W-1:0] ready_list_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ready list and jobs
  logic ready_valid;
  logic ready_take;
  logic [CELL_W-1:0] ready_head;
  ready_entry_t ready_entry;
  logic [SLICES-1:0] select_onehot;
  logic select_any;

  assign desc_take = desc_valid && desc_ready;
  assign scanned_class = (desc.pkt_class == CLASS_TCP) || (desc.pkt_class == CLASS_UDP);
  assign class_drop_bit = (32'(desc.pkt_class) < CLASSES) ? class_drop[desc.pkt_class] : 1'b1;
  assign overloaded = buffer_cells_used > overload_threshold;
  assign decide_no_table = scanned_class && (!image_valid || !scan_enable);
  assign decide_overload = scanned_class && !decide_no_table && overloaded;

  // Fate of the packet
  always_comb begin
    decide_fate   = FATE_SCAN;
    decide_reason = DROP_NONE;
    if (desc.pkt_class == CLASS_MAC_ERROR) begin
      decide_fate   = FATE_DROP;
      decide_reason = DROP_MAC_ERROR;
    end else if (!scanned_class) begin
      decide_fate   = class_drop_bit ? FATE_DROP : FATE_FORWARD;
      decide_reason = class_drop_bit ? DROP_CLASS : DROP_NONE;
    end else if (decide_no_table) begin
      decide_fate   = fail_closed ? FATE_DROP : FATE_FORWARD;
      decide_reason = fail_closed ? DROP_NO_TABLE : DROP_NONE;
    end else if (decide_overload) begin
      decide_fate   = fail_closed ? FATE_DROP : FATE_FORWARD;
      decide_reason = fail_closed ? DROP_OVERLOAD : DROP_NONE;
    end
  end

  always_comb begin
    decide_pending = '0;
    decide_pending.link.id = desc.id;
    decide_pending.link.pred_valid = 1'b0;
    decide_pending.link.pkt_len = desc.pkt_len;
    decide_pending.link.port = desc.port;
    decide_pending.scan = decide_fate == FATE_SCAN;
    decide_pending.direct.id = desc.id;
    decide_pending.direct.drop = decide_fate == FATE_DROP;
    decide_pending.direct.reason = decide_reason;
    decide_pending.direct.status = STATUS_UNSCANNED;
    decide_pending.direct.action = (decide_fate == FATE_DROP) ? ACTION_DROP : ACTION_PASS;
    decide_pending.entry.gen = desc.id.gen;
    decide_pending.entry.payload_offset = desc.payload_offset;
    decide_pending.entry.payload_len = desc.payload_len;
    decide_pending.entry.protocols[PROTO_TCP_BIT] = desc.pkt_class == CLASS_TCP;
    decide_pending.entry.protocols[PROTO_UDP_BIT] = desc.pkt_class == CLASS_UDP;
    decide_pending.entry.src_port = desc.tuple.src_port;
    decide_pending.entry.dst_port = desc.tuple.dst_port;
    decide_pending.entry.tcp_seq = desc.tcp_seq;
  end

  // Waiting for the link
  mgd_fifo #(
      .DEPTH(PENDING_DEPTH),
      .WIDTH(PENDING_W)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(desc_valid),
      .in_ready(desc_ready),
      .in_data(decide_pending),
      .out_valid(pending_valid),
      .out_ready(link_take),
      .out_data(pending_out),
      .count(pending_count)
  );

  assign pending_head = pending_t'(pending_out);

  // The link waits for room in the direct queue, so the packet never has to
  // stay behind after its link has gone.
  assign link_valid = pending_valid && (pending_head.scan || direct_in_ready);
  assign link = pending_head.link;
  assign link_take = link_valid && link_ready;

  // Direct verdicts
  mgd_fifo #(
      .DEPTH(DIRECT_DEPTH),
      .WIDTH(DIRECT_W)
  ) u_direct (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(link_take && !pending_head.scan),
      .in_ready(direct_in_ready),
      .in_data(pending_head.direct),
      .out_valid(direct_valid),
      .out_ready(direct_ready),
      .out_data(direct_out),
      .count(direct_count)
  );

  assign direct = release_verdict_t'(direct_out);

  // Ready list
  mgd_dispatch_ready_list u_ready_list (
      .clk(clk),
      .rst_n(rst_n),
      .append_valid(link_take && pending_head.scan),
      .append_head(pending_head.link.id.head),
      .append_entry(pending_head.entry),
      .out_valid(ready_valid),
      .out_ready(ready_take),
      .out_head(ready_head),
      .out_entry(ready_entry),
      .list_count(ready_list_count)
  );

  // Slice choice. A job is offered only to a slice whose queue has room, so
  // it is taken in the cycle it is offered.
  mgd_dispatch_select u_select (
      .clk(clk),
      .rst_n(rst_n),
      .job_ready(job_ready),
      .job_taken(job_valid),
      .slice_done(slice_done),
      .select_onehot(select_onehot),
      .select_any(select_any)
  );

  assign job_valid  = ready_valid ? select_onehot : '0;
  assign ready_take = ready_valid && select_any;

  always_comb begin
    job = '0;
    job.id.head = ready_head;
    job.id.gen = ready_entry.gen;
    job.payload_offset = ready_entry.payload_offset;
    job.payload_len = ready_entry.payload_len;
    job.protocols = ready_entry.protocols;
    job.src_port = ready_entry.src_port;
    job.dst_port = ready_entry.dst_port;
    job.tcp_seq = ready_entry.tcp_seq;
    job.carry_out_en = 1'b0;
    job.carry_in = '0;
  end

  // Counter pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_class_valid <= 1'b0;
      count_mac_error_valid <= 1'b0;
      count_overload_forward <= 1'b0;
      count_overload_drop <= 1'b0;
      count_no_table_forward <= 1'b0;
      count_no_table_drop <= 1'b0;
      count_class_drop <= 1'b0;
    end else begin
      count_class_valid <= desc_take;
      count_mac_error_valid <= desc_take && (desc.pkt_class == CLASS_MAC_ERROR);
      count_overload_forward <= desc_take && decide_overload && !fail_closed;
      count_overload_drop <= desc_take && decide_overload && fail_closed;
      count_no_table_forward <= desc_take && decide_no_table && !fail_closed;
      count_no_table_drop <= desc_take && decide_no_table && fail_closed;
      count_class_drop <= desc_take && (decide_reason == DROP_CLASS);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take) begin
      count_class <= desc.pkt_class;
      count_mac_error_port <= desc.port;
    end
  end

endmodule
