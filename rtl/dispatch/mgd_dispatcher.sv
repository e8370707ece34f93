// Dispatcher: links every packet for release, keeps one packet per flow in
// scan, and binds packets to engine slices late
//
// A flow descriptor from the tracker sends its release link and enters the
// flow order tables, which put it on the ready list once its flow has
// nothing in scan. A slice with room takes the older of the next packet of
// the flow it scanned last (continuing that flow with its own carry) and the
// head of the ready list, and the least-loaded such slice wins. A slice has
// room while it has credits, one for each free place in its job queue, so
// several of its jobs can be on their way with their carry reads. A flow stays
// held from job to verdict and carry acknowledge. Every job holds a place in
// its slice's ring until its verdict, and the carry acknowledge names that
// place by the job's tag. Unscanned packets of a flow leave through the same
// lists as direct verdicts, so the completions of a flow stay in flow order.
module mgd_dispatcher
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          sweep_done,
    // flow descriptors and the fate of unscanned packets
    input  logic                          flow_desc_valid,
    output logic                          flow_desc_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the TCP case is counted by the tracker
    input  flow_desc_t                    flow_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          fate_valid,
    input  logic             [CELL_W-1:0] fate_head,
    input  fate_t                         fate,
    // jobs
    output logic             [SLICES-1:0] job_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // a slice takes every job it is offered, as the checker asserts
    input  logic             [SLICES-1:0] job_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output scan_job_t                     job,
    input  logic             [SLICES-1:0] job_credit,
    output logic             [SLICES-1:0] slice_finish_ok,
    input  logic             [SLICES-1:0] slice_done,
    // carry of a flow that moves to another slice
    output logic                          carry_read_valid,
    input  logic                          carry_read_ready,
    output flow_handle_t                  carry_read_flow,
    output pkt_id_t                       carry_read_id,
    input  logic                          carry_resp_valid,
    input  pkt_id_t                       carry_resp_id,
    input  carry_t                        carry_resp,
    input  logic                          carry_ack_valid,
    input  job_tag_t                      carry_ack_tag,
    // release links and direct verdicts
    output logic                          link_valid,
    input  logic                          link_ready,
    output release_link_t                 link,
    output logic                          direct_valid,
    input  logic                          direct_ready,
    output release_verdict_t              direct
);

  localparam int unsigned INPUT_DEPTH = 2;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned DIRECT_DEPTH = 2;
  localparam int unsigned FINISH_DEPTH = 4;
  localparam int unsigned JOB_PTR_W = JOB_INDEX_W;
  localparam int unsigned JOB_COUNT_W = $clog2(SLICE_JOBS + 1);
  localparam int unsigned PLACE_W = $clog2(SLICES * SLICE_JOBS);
  localparam int unsigned SLICE_INDEX_W = (SLICES > 1) ? $clog2(SLICES) : 1;
  localparam int unsigned CREDIT_W = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int unsigned INPUT_COUNT_W = $clog2(INPUT_DEPTH + 1);
  localparam int unsigned DIRECT_COUNT_W = $clog2(DIRECT_DEPTH + 1);
  localparam int unsigned FINISH_COUNT_W = $clog2(FINISH_DEPTH + 1);

  typedef struct packed {
    release_link_t link;
    order_link_t   order;
    packet_entry_t packet;
  } input_t;

  typedef struct packed {
    release_verdict_t verdict;
    logic tracked;
  } direct_out_t;

  // Input
  logic input_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue's own valid, checked against link_valid
  logic input_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$bits(input_t)-1:0] input_out;
  input_t input_head;
  input_t input_new;
  logic input_take;
  logic [ARRIVAL_W-1:0] arrival_q;
  logic order_link_ready;
  logic order_link_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancies, watched by the checker
  logic [INPUT_COUNT_W-1:0] input_count;
  logic [LIST_COUNT_W-1:0] ready_list_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Order tables and ready list
  logic order_finish_valid;
  logic order_finish_ready;
  order_finish_t order_finish;
  logic append_valid;
  logic [CELL_W-1:0] append_head;
  ready_entry_t append_entry;
  logic [SLICES-1:0] cand_set;
  successor_t cand_new;
  logic probe_valid;
  logic [CELL_W-1:0] probe_head;
  successor_t probe_successor;
  logic ready_valid;
  logic ready_take;
  logic [CELL_W-1:0] ready_head;
  ready_entry_t ready_entry;

  // Job places of each slice, from issue to verdict
  logic [SLICE_JOBS-1:0] slice_job_pending_q[SLICES];
  logic [SLICE_JOBS-1:0] slice_job_taken_q[SLICES];
  logic [SLICE_JOBS-1:0] slice_job_tracked_q[SLICES];
  logic [JOB_PTR_W-1:0] slice_job_head_q[SLICES];
  logic [JOB_PTR_W-1:0] slice_job_tail_q[SLICES];
  logic [JOB_COUNT_W-1:0] slice_job_count_q[SLICES];
  pkt_id_t last_job_q[SLICES];
  logic [SLICES-1:0] last_job_open;
  logic [SLICES-1:0] holds_carry_q;
  logic [SLICES-1:0] cand_valid_q;
  successor_t cand_q[SLICES];
  logic [CREDIT_W-1:0] slice_credit_q[SLICES];
  logic [SLICES-1:0] head_closed_q;
  logic [SLICES-1:0] head_closed_next;

  // Issue
  logic head_job;
  logic head_direct;
  logic [SLICES-1:0] slice_room;
  logic [SLICES-1:0] cand_usable;
  logic [SLICES-1:0] cand_older;
  logic [SLICES-1:0] take_cand;
  logic [SLICES-1:0] want;
  logic [SLICES-1:0] select_onehot;
  logic select_any;
  logic job_room;
  logic direct_room;
  logic direct_go;
  logic job_go;
  logic issue_continuing;
  logic [SLICE_INDEX_W-1:0] issue_slice;
  pkt_id_t issue_id;
  logic issue_tracked;

  // Second issue stage
  logic i1_job_q;
  logic i1_direct_q;
  logic [SLICE_INDEX_W-1:0] i1_slice_q;
  pkt_id_t i1_id_q;
  logic i1_tracked_q;
  logic i1_continuing_q;
  logic i1_holds_carry_q;
  logic [JOB_PTR_W-1:0] i1_index_q;
  packet_entry_t i1_packet;
  logic [$bits(fate_t)-1:0] i1_fate_raw;
  fate_t i1_fate;
  logic i1_continue_flow;
  job_out_t i1_job;
  direct_out_t i1_direct;

  // Job output and carry
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  logic [$clog2(JOB_DEPTH+1)-1:0] request_count;
  logic [SLICES-1:0] job_sent;
  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved at issue, checked by the checker
  logic direct_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // the queue's own valid, checked against direct_valid
  logic direct_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$bits(direct_out_t)-1:0] direct_out_data;
  direct_out_t direct_head;
  logic [DIRECT_COUNT_W-1:0] direct_count;

  // Finishes
  logic finish_read;
  logic [PLACE_W-1:0] finish_place;
  logic finish_tracked;
  logic finish_taken;
  logic finish_push_q;
  logic finish_taken_q;
  pkt_id_t finish_id;
  order_finish_t slice_finish_in;
  /* verilator lint_off UNUSEDSIGNAL */  // room is counted at the verdict, checked by the checker
  logic slice_finish_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic slice_finish_valid;
  logic slice_finish_take;
  logic [$bits(order_finish_t)-1:0] slice_finish_out;
  logic direct_finish_room;
  logic direct_finish_valid;
  logic direct_finish_take;
  logic direct_finish_push;
  logic [$bits(order_finish_t)-1:0] direct_finish_out;

  // Port handshakes
  logic sweep_done_q;
  logic flow_desc_ready_q;
  logic link_valid_q;
  logic direct_valid_q;
  logic [SLICES-1:0] slice_finish_ok_q;
  logic [INPUT_COUNT_W-1:0] input_count_next;
  logic [DIRECT_COUNT_W-1:0] direct_count_next;
  logic [FINISH_COUNT_W-1:0] slice_finish_count_next;
  logic [FINISH_COUNT_W-1:0] direct_finish_count_next;
  logic finish_waiting_next;
  logic finish_room_next;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancies, watched by the checker
  logic [FINISH_COUNT_W-1:0] slice_finish_count;
  logic [FINISH_COUNT_W-1:0] direct_finish_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Input: a packet leaves the input queue when its release link and its
  // order link go in the same cycle.
  /* verilator lint_off UNUSEDSIGNAL */  // the registers below load from the flag of the next cycle
  logic order_sweep_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic order_sweep_next;

  assign sweep_done = sweep_done_q;
  assign flow_desc_ready = flow_desc_ready_q;

  always_comb begin
    input_new = '0;
    input_new.link.id = flow_desc.desc.id;
    if (flow_desc.tracked && flow_desc.pred_valid) begin
      input_new.link.pred  = flow_desc.pred;
      input_new.order.pred = flow_desc.pred;
    end
    input_new.link.pred_valid = flow_desc.tracked && flow_desc.pred_valid;
    input_new.link.pkt_len = flow_desc.desc.pkt_len;
    input_new.link.port = flow_desc.desc.port;
    input_new.order.id = flow_desc.desc.id;
    input_new.order.pred_valid = flow_desc.tracked && flow_desc.pred_valid;
    input_new.order.entry.gen = flow_desc.desc.id.gen;
    input_new.order.entry.arrival = arrival_q;
    input_new.order.entry.scan = flow_desc.scan;
    input_new.order.entry.tracked = flow_desc.tracked;
    input_new.packet.payload_offset = flow_desc.desc.payload_offset;
    input_new.packet.payload_len = flow_desc.desc.payload_len;
    input_new.packet.protocols[PROTO_TCP_BIT] = flow_desc.desc.pkt_class == CLASS_TCP;
    input_new.packet.protocols[PROTO_UDP_BIT] = flow_desc.desc.pkt_class == CLASS_UDP;
    input_new.packet.src_port = flow_desc.desc.tuple.src_port;
    input_new.packet.dst_port = flow_desc.desc.tuple.dst_port;
    // A SYN takes one sequence number ahead of its payload, so the payload
    // and the carry it leaves are numbered from the next one, as the tracker
    // numbers the flow's expected sequence.
    input_new.packet.tcp_seq = flow_desc.desc.tcp_seq
        + 32'(flow_desc.desc.pkt_class == CLASS_TCP && flow_desc.desc.tcp_flags[TCP_FLAG_SYN]);
    input_new.packet.flow = flow_desc.flow;
    input_new.packet.carry_in_use = flow_desc.scan && flow_desc.carry_in_use;
    input_new.packet.carry_out_en = flow_desc.scan && flow_desc.carry_out_en;
    input_new.packet.scan = flow_desc.scan;
    input_new.packet.overload = flow_desc.overload;
    input_new.packet.overload_drop = flow_desc.overload_drop;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_q <= '0;
    end else if (flow_desc_valid && flow_desc_ready) begin
      arrival_q <= arrival_q + 1'b1;
    end
  end

  mgd_fifo #(
      .DEPTH(INPUT_DEPTH),
      .WIDTH($bits(input_t)),
      .OUTPUT_REGISTER(1'b1)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(flow_desc_valid && flow_desc_ready),
      .in_ready(input_in_ready),
      .in_data(input_new),
      .out_valid(input_valid),
      .out_ready(input_take),
      .out_data(input_out),
      .count(input_count)
  );

  assign input_head = input_t'(input_out);
  assign link_valid = link_valid_q;
  assign link = input_head.link;
  assign order_link_valid = link_valid_q && link_ready;
  assign input_take = link_valid_q && link_ready && order_link_ready;

  // Job fields by head cell
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(packet_entry_t))
  ) u_packet_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(direct_go || job_go),
      .read_addr(issue_id.head),
      .read_data(i1_packet),
      .write_en(input_take),
      .write_addr(input_head.link.id.head),
      .write_data(input_head.packet)
  );

  // Fate of an unscanned packet by head cell, written by the scan policy as
  // the descriptor enters the flow tracker, long before the packet issues
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(fate_t))
  ) u_fate_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(direct_go || job_go),
      .read_addr(issue_id.head),
      .read_data(i1_fate_raw),
      .write_en(fate_valid),
      .write_addr(fate_head),
      .write_data(fate)
  );

  // A packet that took the overload policy at the tracker's head has the
  // scan fate in the fate table, so its own fate comes with its descriptor
  always_comb begin
    i1_fate = fate_t'(i1_fate_raw);
    if (i1_packet.overload) begin
      i1_fate.drop   = i1_packet.overload_drop;
      i1_fate.reason = i1_packet.overload_drop ? DROP_OVERLOAD : DROP_NONE;
    end
    if (i1_packet.scan) begin
      i1_fate = '0;
    end
  end

  // Flow order
  mgd_dispatch_order u_order (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(order_sweep_done),
      .sweep_done_next(order_sweep_next),
      .link_valid(order_link_valid),
      .link_ready(order_link_ready),
      .link(input_head.order),
      .finish_valid(order_finish_valid),
      .finish_ready(order_finish_ready),
      .finish(order_finish),
      .append_valid(append_valid),
      .append_head(append_head),
      .append_entry(append_entry),
      .last_job(last_job_q),
      .last_job_open(last_job_open),
      .cand_set(cand_set),
      .cand(cand_new),
      .probe_valid(probe_valid),
      .probe_head(probe_head),
      .probe_successor(probe_successor)
  );

  mgd_dispatch_ready_list u_ready_list (
      .clk(clk),
      .rst_n(rst_n),
      .append_valid(append_valid),
      .append_head(append_head),
      .append_entry(append_entry),
      .out_valid(ready_valid),
      .out_ready(ready_take),
      .out_head(ready_head),
      .out_entry(ready_entry),
      .list_count(ready_list_count)
  );

  // Continuation is open while the slice's last job has not reached the
  // point where its verdict may be taken, so a finish never races with it.
  // Both decisions come from the registered state of the head job, which is
  // taken as closed for one cycle after each verdict.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_open
    assign last_job_open[slice] = (slice_job_count_q[slice] > JOB_COUNT_W'(1))
        || ((slice_job_count_q[slice] == JOB_COUNT_W'(1)) && !head_closed_q[slice]);
  end

  // Issue choice
  assign head_job = ready_valid && ready_entry.scan;
  assign head_direct = ready_valid && !ready_entry.scan;

  always_comb begin
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      slice_room[slice] = (slice_credit_q[slice] != '0)
          && (slice_job_count_q[slice] < JOB_COUNT_W'(SLICE_JOBS));
      cand_usable[slice] = cand_valid_q[slice] && last_job_open[slice];
      cand_older[slice] = cand_q[slice].entry.arrival - ready_entry.arrival
          >= ARRIVAL_W'(1 << (ARRIVAL_W - 1));
      take_cand[slice] = cand_usable[slice] && (!head_job || cand_older[slice]);
      want[slice] = slice_room[slice] && (head_job || take_cand[slice]);
    end
  end

  mgd_dispatch_select u_select (
      .clk(clk),
      .rst_n(rst_n),
      .job_ready(want),
      .job_taken(job_sent),
      .slice_done(slice_done),
      .select_onehot(select_onehot),
      .select_any(select_any)
  );

  assign job_room = (32'(job_count) + 32'(i1_job_q) < JOB_DEPTH)
      && (32'(request_count) + 32'(i1_job_q) < JOB_DEPTH);
  assign direct_room = 32'(direct_count) + 32'(i1_direct_q) < DIRECT_DEPTH;
  assign direct_go = head_direct && direct_room;
  assign job_go = select_any && job_room && !direct_go;
  assign issue_continuing = |(select_onehot & take_cand);
  assign ready_take = direct_go || (job_go && !issue_continuing);

  always_comb begin
    issue_slice = '0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      if (select_onehot[slice]) begin
        issue_slice = SLICE_INDEX_W'(slice);
      end
    end
  end

  always_comb begin
    issue_id.head = ready_head;
    issue_id.gen  = ready_entry.gen;
    issue_tracked = ready_entry.tracked;
    if (job_go && issue_continuing) begin
      issue_id.head = cand_q[issue_slice].head;
      issue_id.gen  = cand_q[issue_slice].entry.gen;
      issue_tracked = 1'b1;
    end
  end

  assign probe_valid = job_go;
  assign probe_head  = issue_id.head;

  // Job places of each slice: taken at issue, carry pending from the second
  // stage until the acknowledge that names the place, freed when the verdict
  // is taken. The verdict waits for the acknowledge, so a place is freed only
  // after both and a late acknowledge never finds its place reused.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_jobs
    logic issue_here;
    logic second_here;
    logic ack_here;
    logic [JOB_PTR_W-1:0] previous_tail;

    assign issue_here = job_go && select_onehot[slice];
    assign second_here = i1_job_q && (i1_slice_q == SLICE_INDEX_W'(slice));
    assign ack_here = carry_ack_valid && (carry_ack_tag.slice == SLICE_W'(slice));
    assign previous_tail = slice_job_tail_q[slice] - 1'b1;
    assign head_closed_next[slice] = !slice_done[slice] && (slice_job_count_q[slice] != '0)
        && !slice_job_pending_q[slice][slice_job_head_q[slice]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_job_head_q[slice] <= '0;
        slice_job_tail_q[slice] <= '0;
        slice_job_count_q[slice] <= '0;
        slice_credit_q[slice] <= CREDIT_W'(JOB_QUEUE_DEPTH);
        head_closed_q[slice] <= 1'b0;
        cand_valid_q[slice] <= 1'b0;
        holds_carry_q[slice] <= 1'b0;
      end else begin
        if (second_here) begin
          holds_carry_q[slice] <= i1_continuing_q ? (i1_holds_carry_q || i1_packet.carry_out_en)
              : i1_packet.carry_out_en;
        end
        if (issue_here) begin
          slice_job_tail_q[slice] <= slice_job_tail_q[slice] + 1'b1;
        end
        if (slice_done[slice]) begin
          slice_job_head_q[slice] <= slice_job_head_q[slice] + 1'b1;
        end
        slice_job_count_q[slice] <= slice_job_count_q[slice] + JOB_COUNT_W'(issue_here)
            - JOB_COUNT_W'(slice_done[slice]);
        slice_credit_q[slice] <= slice_credit_q[slice] - CREDIT_W'(issue_here)
            + CREDIT_W'(job_credit[slice]);
        head_closed_q[slice] <= head_closed_next[slice];

        // A probe answer and a link can both name the successor of the
        // last job, and then name the same packet.
        if (issue_here) begin
          cand_valid_q[slice] <= 1'b0;
        end else if (cand_set[slice]) begin
          cand_valid_q[slice] <= 1'b1;
        end else if (second_here && probe_successor.valid && probe_successor.entry.scan) begin
          cand_valid_q[slice] <= 1'b1;
        end
      end
    end

    // Place flags. The acknowledge of a job comes long after its second
    // stage, so the two writes never name the same place in one cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_job_pending_q[slice] <= '0;
        slice_job_taken_q[slice] <= '0;
        slice_job_tracked_q[slice] <= '0;
      end else begin
        if (ack_here) begin
          slice_job_pending_q[slice][carry_ack_tag.index] <= 1'b0;
        end
        if (second_here) begin
          slice_job_pending_q[slice][i1_index_q] <= i1_packet.carry_out_en;
        end
        if (issue_here) begin
          slice_job_pending_q[slice][slice_job_tail_q[slice]] <= 1'b1;
          slice_job_taken_q[slice][slice_job_tail_q[slice]] <= 1'b0;
          slice_job_tracked_q[slice][slice_job_tail_q[slice]] <= issue_tracked;
          if (issue_continuing) begin
            slice_job_taken_q[slice][previous_tail] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (issue_here) begin
        last_job_q[slice] <= issue_id;
      end
      if (cand_set[slice]) begin
        cand_q[slice] <= cand_new;
      end else if (second_here && probe_successor.valid) begin
        cand_q[slice] <= probe_successor;
      end
    end
  end

  // Packet ID of every job place, written at issue and read when the
  // verdict is taken
  mgd_ram_1r1w #(
      .DEPTH(SLICES * SLICE_JOBS),
      .WIDTH($bits(pkt_id_t))
  ) u_job_id_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(finish_read),
      .read_addr(finish_place),
      .read_data(finish_id),
      .write_en(job_go),
      .write_addr(PLACE_W'({issue_slice, slice_job_tail_q[issue_slice]})),
      .write_data(issue_id)
  );

  // Second issue stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i1_job_q <= 1'b0;
      i1_direct_q <= 1'b0;
    end else begin
      i1_job_q <= job_go;
      i1_direct_q <= direct_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i1_slice_q <= '0;
      i1_tracked_q <= 1'b0;
      i1_continuing_q <= 1'b0;
      i1_holds_carry_q <= 1'b0;
      i1_index_q <= '0;
    end else if (job_go || direct_go) begin
      i1_slice_q <= issue_slice;
      i1_tracked_q <= issue_tracked;
      i1_continuing_q <= issue_continuing;
      i1_holds_carry_q <= holds_carry_q[issue_slice];
      i1_index_q <= slice_job_tail_q[issue_slice];
    end
  end

  always_ff @(posedge clk) begin
    if (job_go || direct_go) begin
      i1_id_q <= issue_id;
    end
  end

  // A continued job takes the carry the slice holds for the flow, if it
  // holds one. Any other job that starts from the flow's carry reads it.
  assign i1_continue_flow = i1_continuing_q && i1_holds_carry_q && i1_packet.carry_in_use;

  always_comb begin
    i1_job = '0;
    i1_job.slice[i1_slice_q] = 1'b1;
    i1_job.needs_carry = i1_packet.carry_in_use && !i1_continue_flow;
    i1_job.job.id = i1_id_q;
    i1_job.job.tag.slice = SLICE_W'(i1_slice_q);
    i1_job.job.tag.index = i1_index_q;
    i1_job.job.payload_offset = i1_packet.payload_offset;
    i1_job.job.payload_len = i1_packet.payload_len;
    i1_job.job.protocols = i1_packet.protocols;
    i1_job.job.src_port = i1_packet.src_port;
    i1_job.job.dst_port = i1_packet.dst_port;
    i1_job.job.tcp_seq = i1_packet.tcp_seq;
    i1_job.job.carry_out_en = i1_packet.carry_out_en;
    i1_job.job.continue_flow = i1_continue_flow;
    i1_direct = '0;
    i1_direct.tracked = i1_tracked_q;
    i1_direct.verdict.id = i1_id_q;
    i1_direct.verdict.drop = i1_fate.drop;
    i1_direct.verdict.reason = i1_fate.reason;
    i1_direct.verdict.status = STATUS_UNSCANNED;
    i1_direct.verdict.action = i1_fate.drop ? ACTION_DROP : ACTION_PASS;
    i1_direct.verdict.cause = i1_fate.cause;
  end

  // Job and carry queues, and the job output register
  mgd_dispatch_jobs #(
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (i1_job_q),
      .issue_job       (i1_job),
      .issue_flow      (i1_packet.flow),
      .job_count       (job_count),
      .request_count   (request_count),
      .carry_read_valid(carry_read_valid),
      .carry_read_ready(carry_read_ready),
      .carry_read_flow (carry_read_flow),
      .carry_read_id   (carry_read_id),
      .carry_resp_valid(carry_resp_valid),
      .carry_resp_id   (carry_resp_id),
      .carry_resp      (carry_resp),
      .job_valid       (job_valid),
      .job             (job),
      .job_sent        (job_sent)
  );

  // Direct verdicts
  mgd_fifo #(
      .DEPTH(DIRECT_DEPTH),
      .WIDTH($bits(direct_out_t)),
      .OUTPUT_REGISTER(1'b1)
  ) u_direct (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(i1_direct_q),
      .in_ready(direct_in_ready),
      .in_data(i1_direct),
      .out_valid(direct_out_valid),
      .out_ready(direct_valid && direct_ready),
      .out_data(direct_out_data),
      .count(direct_count)
  );

  assign direct_head = direct_out_t'(direct_out_data);
  assign direct_valid = direct_valid_q;
  assign direct = direct_head.verdict;

  // Finishes. Verdicts are taken one a cycle, so at most one slice finishes
  // in a cycle. The finish enters its queue a cycle after the verdict, with
  // the packet ID read from the place, so the room a verdict needs is counted
  // with the finish still on its way.
  always_comb begin
    finish_read = 1'b0;
    finish_place = '0;
    finish_tracked = 1'b0;
    finish_taken = 1'b0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      if (slice_done[slice]) begin
        finish_read = 1'b1;
        finish_place = PLACE_W'({SLICE_INDEX_W'(slice), slice_job_head_q[slice]});
        finish_tracked = slice_job_tracked_q[slice][slice_job_head_q[slice]];
        finish_taken = slice_job_taken_q[slice][slice_job_head_q[slice]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_push_q <= 1'b0;
    end else begin
      finish_push_q <= finish_read && finish_tracked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_taken_q <= 1'b0;
    end else if (finish_read) begin
      finish_taken_q <= finish_taken;
    end
  end

  assign slice_finish_in.id = finish_id;
  assign slice_finish_in.taken = finish_taken_q;

  mgd_fifo #(
      .DEPTH(FINISH_DEPTH),
      .WIDTH($bits(order_finish_t))
  ) u_slice_finish (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish_push_q),
      .in_ready(slice_finish_in_ready),
      .in_data(slice_finish_in),
      .out_valid(slice_finish_valid),
      .out_ready(slice_finish_take),
      .out_data(slice_finish_out),
      .count(slice_finish_count)
  );

  mgd_fifo #(
      .DEPTH(FINISH_DEPTH),
      .WIDTH($bits(order_finish_t))
  ) u_direct_finish (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(direct_finish_push),
      .in_ready(direct_finish_room),
      .in_data({direct_head.verdict.id, 1'b0}),
      .out_valid(direct_finish_valid),
      .out_ready(direct_finish_take),
      .out_data(direct_finish_out),
      .count(direct_finish_count)
  );

  assign order_finish_valid = slice_finish_valid || direct_finish_valid;
  assign order_finish = direct_finish_valid ? order_finish_t'(direct_finish_out)
      : order_finish_t'(slice_finish_out);
  assign direct_finish_take = direct_finish_valid && order_finish_ready;
  assign slice_finish_take = !direct_finish_valid && slice_finish_valid && order_finish_ready;
  assign direct_finish_push = direct_valid && direct_ready && direct_head.tracked;

  // Port handshakes from registers. Each is worked out a cycle ahead from the
  // counts that the queues take next, so it changes in the same cycle as the
  // queues behind it. The ports open with the order tables' sweep done.
  assign input_count_next = input_count
      + INPUT_COUNT_W'(flow_desc_valid && flow_desc_ready && input_in_ready)
      - INPUT_COUNT_W'(input_take);
  assign direct_count_next = direct_count + DIRECT_COUNT_W'(i1_direct_q && direct_in_ready)
      - DIRECT_COUNT_W'(direct_valid && direct_ready);
  assign slice_finish_count_next = slice_finish_count
      + FINISH_COUNT_W'(finish_push_q && slice_finish_in_ready)
      - FINISH_COUNT_W'(slice_finish_take);
  assign direct_finish_count_next = direct_finish_count
      + FINISH_COUNT_W'(direct_finish_push && direct_finish_room)
      - FINISH_COUNT_W'(direct_finish_take);
  assign finish_waiting_next = (slice_finish_count_next != '0) || (direct_finish_count_next != '0);
  assign finish_room_next = 32'(slice_finish_count_next) + 32'(finish_read && finish_tracked)
      < FINISH_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done_q <= 1'b0;
      flow_desc_ready_q <= 1'b0;
      link_valid_q <= 1'b0;
      direct_valid_q <= 1'b0;
      slice_finish_ok_q <= '0;
    end else begin
      sweep_done_q <= order_sweep_next;
      flow_desc_ready_q <= order_sweep_next && (input_count_next != INPUT_COUNT_W'(INPUT_DEPTH));
      link_valid_q <= order_sweep_next && (input_count_next != '0)
          && (!finish_waiting_next || !input_take);
      direct_valid_q <= (direct_count_next != '0)
          && (direct_finish_count_next != FINISH_COUNT_W'(FINISH_DEPTH));
      slice_finish_ok_q <= finish_room_next ? head_closed_next : '0;
    end
  end

  assign slice_finish_ok = slice_finish_ok_q;

endmodule
