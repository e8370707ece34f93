// Bound checker of mgd_dispatch_order
module mgd_dispatch_order_chk
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sweep_done,
    input logic                          link_ready,
    input logic                          finish_ready,
    input logic                          op_valid_s1,
    input logic                          op_finish_s1,
    input pkt_id_t                       op_id_s1,
    input logic                          pred_held_s1,
    input logic                          entry_held_s1,
    input logic          [PKT_GEN_W-1:0] entry_gen_s1,
    input logic                          successor_valid_s1,
    input logic                          append_valid,
    input logic          [   SLICES-1:0] cand_set,
    input logic                          link_valid,
    input order_link_t                   link,
    input logic                          finish_valid,
    input order_finish_t                 finish,
    input logic          [   CELL_W-1:0] append_head,
    input ready_entry_t                  append_entry
);

  a_closed_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !link_ready && !finish_ready);

  // A packet is finished once, while its head still holds it
  a_finish_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && op_valid_s1 && op_finish_s1 |-> entry_held_s1 && entry_gen_s1 == op_id_s1.gen);

  // At most one successor per packet
  a_one_successor :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_done && op_valid_s1 && !op_finish_s1 && pred_held_s1 |-> !successor_valid_s1);

  // A waiting packet is offered to at most one slice
  a_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cand_set));
  a_candidate_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (cand_set != '0) |-> !append_valid);

  // Packets by head cell, seen at the ports: held from link to finish when
  // the flow is tracked, not yet eligible, and waiting on a predecessor that
  // was held when the link was taken
  logic [CELLS-1:0] order_held_q;
  logic [CELLS-1:0] order_pending_q;
  logic [PKT_GEN_W-1:0] order_gen_q[CELLS];
  logic [CELLS-1:0] order_waits_q;
  logic [CELLS-1:0] order_successor_valid_q;
  logic [CELL_W-1:0] order_successor_q[CELLS];
  logic order_link_take;
  logic order_finish_take;
  logic order_pred_held;
  logic [CELL_W-1:0] order_finish_successor;

  assign order_link_take = link_valid && link_ready;
  assign order_finish_take = finish_valid && finish_ready;
  assign order_pred_held = link.pred_valid && order_held_q[link.pred.head]
      && (order_gen_q[link.pred.head] == link.pred.gen);
  assign order_finish_successor = order_successor_q[finish.id.head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_held_q <= '0;
      order_pending_q <= '0;
      order_waits_q <= '0;
      order_successor_valid_q <= '0;
    end else begin
      if (append_valid) order_pending_q[append_head] <= 1'b0;
      if (order_finish_take) begin
        order_held_q[finish.id.head] <= 1'b0;
        order_successor_valid_q[finish.id.head] <= 1'b0;
        if (order_successor_valid_q[finish.id.head]) begin
          order_waits_q[order_finish_successor] <= 1'b0;
          if (finish.taken) order_pending_q[order_finish_successor] <= 1'b0;
        end
      end
      if (order_link_take) begin
        order_held_q[link.id.head] <= link.entry.tracked;
        order_pending_q[link.id.head] <= 1'b1;
        order_waits_q[link.id.head] <= order_pred_held;
        order_successor_valid_q[link.id.head] <= 1'b0;
        if (order_pred_held) order_successor_valid_q[link.pred.head] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_link_take) begin
      order_gen_q[link.id.head] <= link.id.gen;
      if (order_pred_held) order_successor_q[link.pred.head] <= link.id.head;
    end
  end

  // A packet becomes eligible once, and only after its predecessor finished
  a_append_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> order_pending_q[append_head] && order_gen_q[append_head] == append_entry.gen);
  a_append_in_flow_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> !order_waits_q[append_head]);

endmodule

bind mgd_dispatch_order mgd_dispatch_order_chk u_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_done(sweep_done),
    .link_ready(link_ready),
    .finish_ready(finish_ready),
    .op_valid_s1(op_valid_s1),
    .op_finish_s1(op_s1.kind == OP_FINISH),
    .op_id_s1(op_s1.id),
    .pred_held_s1(pred_held_s1),
    .entry_held_s1(entry_s1.held),
    .entry_gen_s1(entry_s1.gen),
    .successor_valid_s1(successor_s1.valid),
    .append_valid(append_valid),
    .cand_set(cand_set),
    .link_valid(link_valid),
    .link(link),
    .finish_valid(finish_valid),
    .finish(finish),
    .append_head(append_head),
    .append_entry(append_entry)
);
