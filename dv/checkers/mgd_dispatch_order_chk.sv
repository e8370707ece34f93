// Bound checker of mgd_dispatch_order
module mgd_dispatch_order_chk
  import mgd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sweep_done,
    input logic                    link_ready,
    input logic                    finish_ready,
    input logic                    op_valid_s1,
    input logic                    op_finish_s1,
    input pkt_id_t                 op_id_s1,
    input logic                    pred_held_s1,
    input logic                    entry_held_s1,
    input logic    [PKT_GEN_W-1:0] entry_gen_s1,
    input logic                    successor_valid_s1,
    input logic                    append_valid,
    input logic    [   SLICES-1:0] cand_set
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
    .cand_set(cand_set)
);
