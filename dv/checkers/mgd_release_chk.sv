// Bound checker of mgd_release
module mgd_release_chk
  import mgd_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             sweep_done,
    input logic                             link_valid,
    input logic                             link_ready,
    input release_link_t                    link,
    input logic                             direct_valid,
    input logic                             direct_ready,
    input release_verdict_t                 direct,
    input logic             [   SLICES-1:0] slice_verdict_valid,
    input logic             [   SLICES-1:0] slice_verdict_ready,
    input verdict_t                         slice_verdict      [SLICES],
    input logic                             egress_job_valid,
    input logic                             egress_job_ready,
    input pkt_id_t                          egress_job_id,
    input logic                             drop_valid,
    input logic                             drop_ready,
    input pkt_id_t                          drop_id,
    input logic                             op_valid_s1,
    input logic             [          1:0] op_kind_s1,
    input pkt_id_t                          op_id_s1,
    input pkt_id_t                          op_pred_s1,
    input logic                             op_pred_valid_s1,
    input logic                             entry_linked_s1,
    input logic                             entry_waiting_s1,
    input logic                             entry_verdict_in_s1,
    input logic             [PKT_GEN_W-1:0] entry_gen_s1,
    input logic                             successor_valid_s1,
    input logic                             gone_in_valid,
    input logic                             gone_in_ready,
    input logic                             egress_push,
    input logic                             egress_in_ready,
    input logic                             drop_push,
    input logic                             drop_in_ready
);

  localparam logic [1:0] KIND_LINK = 2'd0;
  localparam logic [1:0] KIND_VERDICT = 2'd1;
  localparam logic [1:0] KIND_PRED_GONE = 2'd2;

  // Nothing taken in reset or during the sweep
  a_closed_in_sweep :
  assert property (@(posedge clk)
      !sweep_done |-> !link_ready && !direct_ready && slice_verdict_ready == '0);
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !egress_job_valid && !drop_valid);

  // Input handshakes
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
  a_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {link_ready, direct_ready, slice_verdict_ready}
  ));

  logic [SLICES-1:0] slice_stall_q;
  pkt_id_t slice_id_q[SLICES];

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_stall_q[slice] <= 1'b0;
      end else begin
        slice_stall_q[slice] <= slice_verdict_valid[slice] && !slice_verdict_ready[slice];
      end
    end

    always_ff @(posedge clk) begin
      slice_id_q[slice] <= slice_verdict[slice].id;
    end

    a_slice_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_stall_q[slice] |-> slice_verdict_valid[slice]
        && slice_verdict[slice].id == slice_id_q[slice]);
  end

  // Output handshakes
  a_egress_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_job_valid && !egress_job_ready |=> egress_job_valid && $stable(
      egress_job_id
  ));
  a_drop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid && !drop_ready |=> drop_valid && $stable(
      drop_id
  ));

  // The link of a packet is processed before its verdict, and once
  a_link_before_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s1 && op_kind_s1 == KIND_VERDICT |-> entry_linked_s1
      && entry_gen_s1 == op_id_s1.gen && !entry_verdict_in_s1);

  // At most one successor per packet
  a_one_successor :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s1 && op_kind_s1 == KIND_LINK && op_pred_valid_s1 && entry_linked_s1
      && entry_gen_s1 == op_pred_s1.gen |-> !successor_valid_s1);

  // A queued predecessor release reaches a successor that waits with its verdict in
  a_successor_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s1 && op_kind_s1 == KIND_PRED_GONE |-> entry_linked_s1 && entry_waiting_s1
      && entry_verdict_in_s1 && entry_gen_s1 == op_id_s1.gen);

  // Queue room reserved at entry
  a_gone_room :
  assert property (@(posedge clk) disable iff (!rst_n) gone_in_valid |-> gone_in_ready);
  a_egress_room :
  assert property (@(posedge clk) disable iff (!rst_n) egress_push |-> egress_in_ready);
  a_drop_room :
  assert property (@(posedge clk) disable iff (!rst_n) drop_push |-> drop_in_ready);
  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(egress_push && drop_push));

  // Test plan cover points
  c_released_after_predecessor :
  cover property (@(posedge clk) disable iff (!rst_n) op_valid_s1 && op_kind_s1 == 2'd2);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid && drop_ready);

endmodule

bind mgd_release mgd_release_chk u_release_chk (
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
    .drop_valid(drop_valid),
    .drop_ready(drop_ready),
    .drop_id(drop_id),
    .op_valid_s1(op_valid_s1),
    .op_kind_s1(op_s1.kind),
    .op_id_s1(op_s1.id),
    .op_pred_s1(op_s1.pred),
    .op_pred_valid_s1(op_s1.pred_valid),
    .entry_linked_s1(entry_s1.linked),
    .entry_waiting_s1(entry_s1.waiting),
    .entry_verdict_in_s1(entry_s1.verdict_in),
    .entry_gen_s1(entry_s1.gen),
    .successor_valid_s1(successor_s1.valid),
    .gone_in_valid(gone_in_valid),
    .gone_in_ready(gone_in_ready),
    .egress_push(release_en && !release_drop),
    .egress_in_ready(egress_in_ready),
    .drop_push(release_en && release_drop),
    .drop_in_ready(drop_in_ready)
);
