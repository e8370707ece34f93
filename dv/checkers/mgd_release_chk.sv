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
    input verdict_t                         slice_verdict       [SLICES],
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
    input logic                             drop_in_ready,
    input logic                             release_notice_valid,
    input pkt_id_t                          release_notice_id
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

  // Packets in the scheduler by head cell, seen at the ports: linked and not
  // yet released, with a verdict, and waiting on a predecessor that was still
  // in when the link was taken
  logic [CELLS-1:0] order_alive_q;
  logic [CELLS-1:0] order_verdict_q;
  logic [PKT_GEN_W-1:0] order_gen_q[CELLS];
  logic [CELLS-1:0] order_waits_q;
  logic [CELLS-1:0] order_successor_valid_q;
  logic [CELL_W-1:0] order_successor_q[CELLS];
  logic order_link_take;
  logic order_pred_alive;

  assign order_link_take = link_valid && link_ready;

  // A predecessor whose release notice is out in this cycle has gone
  assign order_pred_alive = link.pred_valid && order_alive_q[link.pred.head]
      && (order_gen_q[link.pred.head] == link.pred.gen)
      && !(release_notice_valid && release_notice_id.head == link.pred.head);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_alive_q <= '0;
      order_verdict_q <= '0;
      order_waits_q <= '0;
      order_successor_valid_q <= '0;
    end else begin
      if (release_notice_valid) begin
        order_alive_q[release_notice_id.head] <= 1'b0;
        order_successor_valid_q[release_notice_id.head] <= 1'b0;
        if (order_successor_valid_q[release_notice_id.head]) begin
          order_waits_q[order_successor_q[release_notice_id.head]] <= 1'b0;
        end
      end
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        if (slice_verdict_valid[slice] && slice_verdict_ready[slice]) begin
          order_verdict_q[slice_verdict[slice].id.head] <= 1'b1;
        end
      end
      if (direct_valid && direct_ready) order_verdict_q[direct.id.head] <= 1'b1;
      if (order_link_take) begin
        order_alive_q[link.id.head] <= 1'b1;
        order_verdict_q[link.id.head] <= 1'b0;
        order_waits_q[link.id.head] <= order_pred_alive;
        order_successor_valid_q[link.id.head] <= 1'b0;
        if (order_pred_alive) begin
          order_successor_valid_q[link.pred.head] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_link_take) begin
      order_gen_q[link.id.head] <= link.id.gen;
      if (order_pred_alive) order_successor_q[link.pred.head] <= link.id.head;
    end
  end

  // Packets ready to leave: verdict in and predecessor gone. While one is
  // ready, some packet leaves within RELEASE_WAIT_MAX cycles unless the drop
  // output is held off or the drop queue is still full from such a hold,
  // which stops the operation stage until the queue has drained one entry.
  localparam int unsigned RELEASE_WAIT_MAX = 2;

  logic [CELL_W:0] order_ready_count_q;
  logic [3:0] order_release_wait_q;
  logic order_notice_frees;
  logic [CELL_W-1:0] order_notice_successor;
  logic [CELL_W:0] order_ready_add;

  assign order_notice_successor = order_successor_q[release_notice_id.head];
  assign order_notice_frees = release_notice_valid
      && order_successor_valid_q[release_notice_id.head];

  always_comb begin
    order_ready_add = '0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      if (slice_verdict_valid[slice] && slice_verdict_ready[slice]
          && (!order_waits_q[slice_verdict[slice].id.head]
          || (order_notice_frees && order_notice_successor == slice_verdict[slice].id.head))) begin
        order_ready_add = order_ready_add + 1'b1;
      end
    end
    if (direct_valid && direct_ready && (!order_waits_q[direct.id.head]
        || (order_notice_frees && order_notice_successor == direct.id.head))) begin
      order_ready_add = order_ready_add + 1'b1;
    end
    if (order_notice_frees && order_verdict_q[order_notice_successor]) begin
      order_ready_add = order_ready_add + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ready_count_q  <= '0;
      order_release_wait_q <= '0;
    end else begin
      order_ready_count_q <= order_ready_count_q + order_ready_add
          - (CELL_W + 1)'(release_notice_valid);
      if (order_ready_count_q == '0 || release_notice_valid || (drop_valid && !drop_ready)
          || !drop_in_ready) begin
        order_release_wait_q <= '0;
      end else if (order_release_wait_q != '1) begin
        order_release_wait_q <= order_release_wait_q + 1'b1;
      end
    end
  end

  a_release_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(order_release_wait_q) <= RELEASE_WAIT_MAX);

  // Every release is of a linked packet with its verdict in, once, and after
  // the predecessor it was linked behind
  a_release_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_notice_valid |-> order_alive_q[release_notice_id.head]
      && order_gen_q[release_notice_id.head] == release_notice_id.gen);
  a_release_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_notice_valid |-> order_verdict_q[release_notice_id.head]);
  a_release_in_flow_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_notice_valid |-> !order_waits_q[release_notice_id.head]);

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
    .drop_in_ready(drop_in_ready),
    .release_notice_valid(release_notice_valid),
    .release_notice_id(release_notice_id)
);
