// Bound checker of mgd_dispatcher
module mgd_dispatcher_chk
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                desc_valid,
    input logic                                desc_ready,
    input pkt_desc_t                           desc,
    input logic             [      SLICES-1:0] job_valid,
    input logic             [      SLICES-1:0] job_ready,
    input scan_job_t                           job,
    input logic                                link_valid,
    input logic                                link_ready,
    input release_link_t                       link,
    input logic                                direct_valid,
    input logic                                direct_ready,
    input release_verdict_t                    direct,
    input logic                                link_take,
    input logic                                pending_scan,
    input logic                                direct_in_ready,
    input logic                                ready_valid,
    input logic             [LIST_COUNT_W-1:0] ready_list_count
);

  // Inputs known
  a_desc_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(desc_valid));
  a_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !$isunknown(desc));
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {job_ready, link_ready, direct_ready}
  ));

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !desc_ready && !link_valid && !direct_valid && (job_valid == '0));

  // Input handshake as the parser gives it
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));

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
  a_link_known :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> !$isunknown(link));
  a_direct_known :
  assert property (@(posedge clk) disable iff (!rst_n) direct_valid |-> !$isunknown(direct));
  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid != '0) |-> !$isunknown(job));

  // Jobs go to one slice with room, and a waiting job never idles a free slice
  a_job_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_valid));
  a_job_to_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid & ~job_ready) == '0);
  a_job_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_valid && (job_ready != '0) |-> (job_valid != '0));
  a_job_no_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_valid != '0) |-> !job.carry_in.valid && !job.carry_out_en);
  a_job_protocol :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid != '0) |-> $onehot(
      job.protocols
  ));

  // A direct verdict always finds room once its link is taken
  a_direct_room :
  assert property (@(posedge clk) disable iff (!rst_n) link_take && !pending_scan |-> direct_in_ready);

  // Unscanned verdicts
  a_direct_unscanned :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid |-> direct.status == STATUS_UNSCANNED);
  a_direct_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid |-> direct.drop == (direct.reason != DROP_NONE));
  a_link_no_pred :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> !link.pred_valid);

  // The ready list never holds more packets than the buffer
  a_list_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ready_list_count) <= CELLS);

  // Cover points
  c_link_waits_for_direct_room :
  cover property (@(posedge clk) disable iff (!rst_n) !link_valid && !direct_in_ready && !pending_scan);
  c_job_with_choice :
  cover property (@(posedge clk) disable iff (!rst_n) (job_valid != '0) && !$onehot(job_ready));
  c_job_waits :
  cover property (@(posedge clk) disable iff (!rst_n) ready_valid && (job_ready == '0));
  for (genvar r = 0; r < 8; r++) begin : g_reason_cover
    if (r != int'(DROP_VERDICT) && r != int'(DROP_FLOW_FLAG)) begin : g_used
      c_reason :
      cover property (@(posedge clk) disable iff (!rst_n)
          direct_valid && direct_ready && (direct.reason == drop_reason_e'(r)));
    end
  end

endmodule

bind mgd_dispatcher mgd_dispatcher_chk u_dispatcher_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .desc(desc),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job(job),
    .link_valid(link_valid),
    .link_ready(link_ready),
    .link(link),
    .direct_valid(direct_valid),
    .direct_ready(direct_ready),
    .direct(direct),
    .link_take(link_take),
    .pending_scan(pending_head.scan),
    .direct_in_ready(direct_in_ready),
    .ready_valid(ready_valid),
    .ready_list_count(ready_list_count)
);
