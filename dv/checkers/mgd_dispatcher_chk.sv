// Bound checker of mgd_dispatcher
module mgd_dispatcher_chk
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
#(
    parameter  int unsigned FINISH_DEPTH = 4,
    localparam int unsigned CREDIT_W     = $clog2(JOB_QUEUE_DEPTH + 1)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                sweep_done,
    input logic                                flow_desc_valid,
    input logic                                flow_desc_ready,
    input flow_desc_t                          flow_desc,
    input logic                                fate_valid,
    input logic             [      CELL_W-1:0] fate_head,
    input logic             [      SLICES-1:0] job_valid,
    input logic             [      SLICES-1:0] job_ready,
    input scan_job_t                           job,
    input logic             [      SLICES-1:0] job_credit,
    input logic             [      SLICES-1:0] select_onehot,
    input logic                                job_go,
    input logic             [CREDIT_W-1:0]     credit              [SLICES],
    input logic             [      SLICES-1:0] slice_finish_ok,
    input logic             [      SLICES-1:0] slice_done,
    input logic                                carry_read_valid,
    input logic                                carry_read_ready,
    input pkt_id_t                             carry_read_id,
    input logic                                carry_resp_valid,
    input logic                                carry_ack_valid,
    input job_tag_t                            carry_ack_tag,
    input logic             [  SLICE_JOBS-1:0] pending             [SLICES],
    input logic             [ JOB_INDEX_W-1:0] head                [SLICES],
    input logic             [ JOB_INDEX_W:0]   count               [SLICES],
    input logic                                finish_push,
    input logic                                finish_in_ready,
    input logic                                link_valid,
    input logic                                link_ready,
    input release_link_t                       link,
    input logic                                direct_valid,
    input logic                                direct_ready,
    input release_verdict_t                    direct,
    input logic             [      SLICES-1:0] job_next_valid,
    input scan_job_t                           job_next,
    input logic                                needs_carry,
    input pkt_id_t                             response_id,
    input logic                                i1_job,
    input logic                                i1_direct,
    input logic                                i1_needs_carry,
    input logic                                job_in_ready,
    input logic                                request_in_ready,
    input logic                                response_in_ready,
    input logic                                direct_in_ready,
    input logic             [LIST_COUNT_W-1:0] ready_list_count,
    input logic                                input_valid,
    input logic                                input_in_ready,
    input logic                                order_link_ready,
    input logic                                direct_out_valid,
    input logic                                direct_finish_room,
    input logic             [$clog2(FINISH_DEPTH+1)-1:0] slice_finish_count,
    input logic             [      SLICES-1:0] head_closed,
    input logic                                request_valid
);

  // Inputs known
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {flow_desc_valid, carry_resp_valid}
  ));
  a_flow_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) flow_desc_valid |-> !$isunknown(flow_desc));
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_ready, link_ready, direct_ready, carry_read_ready, slice_done}
  ));

  // Closed in reset and until the sweep is done
  a_closed_in_reset :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !flow_desc_ready && !link_valid && !direct_valid && (job_valid == '0)
      && !carry_read_valid);
  a_closed_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !flow_desc_ready);

  // A direct verdict reads a fate the scan policy wrote for its head cell
  logic [CELLS-1:0] fate_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fate_written_q <= '0;
    end else begin
      if (direct_valid && direct_ready) fate_written_q[direct.id.head] <= 1'b0;
      if (fate_valid) fate_written_q[fate_head] <= 1'b1;
    end
  end

  a_direct_fate_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid |-> fate_written_q[direct.id.head]);

  // A packet that took the overload policy at the tracker's head is unscanned
  a_overload_unscanned :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_desc_valid && flow_desc.overload |-> !flow_desc.scan);
  a_overload_drop_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_desc_valid && flow_desc.overload_drop |-> flow_desc.overload);

  a_flow_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_desc_valid && !flow_desc_ready |=> flow_desc_valid && $stable(
      flow_desc
  ));

  // Port handshakes come from registers, worked out a cycle ahead, and
  // match the queues behind them
  a_flow_desc_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) flow_desc_ready |-> input_in_ready);
  a_link_valid_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid == (input_valid && order_link_ready));
  a_direct_valid_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid == (direct_out_valid && direct_finish_room));
  a_finish_ok_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_finish_ok == ((32'(slice_finish_count) + 32'(finish_push) < FINISH_DEPTH) ? head_closed : '0));
  a_carry_read_valid_registered :
  assert property (@(posedge clk) disable iff (!rst_n) carry_read_valid == request_valid);

  // Output handshakes
  a_link_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && !link_ready |=> link_valid && $stable(
      link
  ));
  a_direct_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid && !direct_ready |=> direct_valid && $stable(
      direct
  ));
  a_carry_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      carry_read_valid && !carry_read_ready |=> carry_read_valid && $stable(
      carry_read_id
  ));
  a_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> !$isunknown(link));
  a_direct_known :
  assert property (@(posedge clk) disable iff (!rst_n) direct_valid |-> !$isunknown(direct));
  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid != '0) |-> !$isunknown(job));

  // A job goes to one slice, which has a queue place for it and takes it
  a_job_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_valid));
  a_job_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid & ~job_ready) == '0);
  a_job_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid != '0) |-> $onehot(
      job.protocols
  ));

  // Credits: a slice's credits never go below zero or above its job queue
  // places, so a job always finds a place in the queue
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_credit
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(credit[slice]) <= JOB_QUEUE_DEPTH);
    a_credit_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_go && select_onehot[slice] |-> credit[slice] != '0);
    a_credit_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_credit[slice] && !(job_go && select_onehot[slice])
        |-> 32'(credit[slice]) < JOB_QUEUE_DEPTH);
    c_credits_out :
    cover property (@(posedge clk) disable iff (!rst_n) credit[slice] == '0);
  end

  // A continued job brings no carry, and a read carry belongs to its job
  // Both are checked as the job leaves the queue for the output register
  a_continue_no_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_next_valid != '0) && job_next.continue_flow |-> !needs_carry
      && (job_next.carry_in == '0));
  a_carry_for_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_next_valid != '0) && needs_carry |-> response_id == job_next.id);
  a_job_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_next_valid != '0) |=> (job_valid == $past(job_next_valid)) && (job == $past(job_next)));

  // A job's tag names the slice it goes to
  a_job_tag_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_valid != '0) |-> (32'(job.tag.slice) < SLICES) && job_valid[job.tag.slice]);

  // An acknowledge names a place in use whose carry write is outstanding,
  // and a place is freed (its verdict taken) only after its acknowledge
  logic [JOB_INDEX_W-1:0] ack_offset;
  logic ack_in_use;

  always_comb begin
    ack_offset = '0;
    ack_in_use = 1'b0;
    if (32'(carry_ack_tag.slice) < SLICES) begin
      ack_offset = carry_ack_tag.index - head[carry_ack_tag.slice];
      ack_in_use = (JOB_INDEX_W + 1)'(ack_offset) < count[carry_ack_tag.slice];
    end
  end

  a_ack_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(carry_ack_valid));
  a_ack_names_pending_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      carry_ack_valid |-> ack_in_use && pending[carry_ack_tag.slice][carry_ack_tag.index]);
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_place
    a_place_freed_after_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_done[slice] |-> (count[slice] != '0) && !pending[slice][head[slice]]);
    // The slice may offer its verdict in any cycle, so the permission at the
    // port must already wait for the head job's acknowledge.
    a_finish_ok_after_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_finish_ok[slice] |-> (count[slice] != '0) && !pending[slice][head[slice]]);
  end

  // Verdicts are taken one at a time, and only where allowed
  a_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slice_done));
  a_done_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (slice_done & ~slice_finish_ok) == '0);

  // Queue room reserved at issue
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) i1_job |-> job_in_ready);
  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      i1_job && i1_needs_carry |-> request_in_ready);
  a_response_room :
  assert property (@(posedge clk) disable iff (!rst_n) carry_resp_valid |-> response_in_ready);
  a_direct_room :
  assert property (@(posedge clk) disable iff (!rst_n) i1_direct |-> direct_in_ready);
  a_finish_room :
  assert property (@(posedge clk) disable iff (!rst_n) finish_push |-> finish_in_ready);

  // Unscanned verdicts
  a_direct_unscanned :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid |-> direct.status == STATUS_UNSCANNED);
  a_direct_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid |-> direct.drop == (direct.reason != DROP_NONE));

  // The ready list never holds more packets than the buffer
  a_list_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ready_list_count) <= CELLS);

  // Cover points
  c_continued :
  cover property (@(posedge clk) disable iff (!rst_n) (job_valid != '0) && job.continue_flow);
  c_carry_read :
  cover property (@(posedge clk) disable iff (!rst_n) (job_next_valid != '0) && needs_carry);
  c_job_with_choice :
  cover property (@(posedge clk) disable iff (!rst_n) (job_valid != '0) && !$onehot(job_ready));
  for (genvar r = 0; r < 8; r++) begin : g_reason_cover
    if (r != int'(DROP_VERDICT) && r != int'(DROP_FLOW_FLAG)) begin : g_used
      c_reason :
      cover property (@(posedge clk) disable iff (!rst_n)
          direct_valid && direct_ready && (direct.reason == drop_reason_e'(r)));
    end
  end

endmodule

bind mgd_dispatcher mgd_dispatcher_chk #(
    .FINISH_DEPTH(FINISH_DEPTH)
) u_dispatcher_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
    .flow_desc_valid(flow_desc_valid),
    .flow_desc_ready(flow_desc_ready),
    .flow_desc(flow_desc),
    .fate_valid(fate_valid),
    .fate_head(fate_head),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job(job),
    .job_credit(job_credit),
    .select_onehot(select_onehot),
    .job_go(job_go),
    .credit(slice_credit_q),
    .slice_finish_ok(slice_finish_ok),
    .slice_done(slice_done),
    .carry_read_valid(carry_read_valid),
    .carry_read_ready(carry_read_ready),
    .carry_read_id(carry_read_id),
    .carry_resp_valid(carry_resp_valid),
    .carry_ack_valid(carry_ack_valid),
    .carry_ack_tag(carry_ack_tag),
    .pending(slice_job_pending_q),
    .head(slice_job_head_q),
    .count(slice_job_count_q),
    .finish_push(finish_push_q),
    .finish_in_ready(slice_finish_in_ready),
    .link_valid(link_valid),
    .link_ready(link_ready),
    .link(link),
    .direct_valid(direct_valid),
    .direct_ready(direct_ready),
    .direct(direct),
    .job_next_valid(u_jobs.job_next_valid),
    .job_next(u_jobs.job_next),
    .needs_carry(u_jobs.job_head.needs_carry),
    .response_id(u_jobs.response_head.id),
    .i1_job(i1_job_q),
    .i1_direct(i1_direct_q),
    .i1_needs_carry(i1_job.needs_carry),
    .job_in_ready(u_jobs.job_in_ready),
    .request_in_ready(u_jobs.request_in_ready),
    .response_in_ready(u_jobs.response_in_ready),
    .direct_in_ready(direct_in_ready),
    .ready_list_count(ready_list_count),
    .input_valid(input_valid),
    .input_in_ready(input_in_ready),
    .order_link_ready(order_link_ready),
    .direct_out_valid(direct_out_valid),
    .direct_finish_room(direct_finish_room),
    .slice_finish_count(slice_finish_count),
    .head_closed(head_closed_q),
    .request_valid(u_jobs.request_valid)
);
