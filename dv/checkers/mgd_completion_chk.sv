// Bound checker of mgd_completion
module mgd_completion_chk
  import mgd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          completion_valid,
    input logic                          completion_ready,
    input flow_completion_t              completion,
    input logic                          result_valid,
    input flow_result_t                  result,
    input logic                          pending_valid,
    input pkt_id_t                       pending_id,
    input logic             [       2:0] pending_tag,
    input logic                          answered_in_ready,
    input logic             [SLICES-1:0] release_slice_valid,
    input logic                          release_direct_valid
);

  a_completion_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      completion_valid && !completion_ready |=> completion_valid && $stable(
      completion.id
  ));

  // Answers come in completion order, each to a waiting verdict with room
  a_answer_waited :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> pending_valid
      && result.id == pending_id && result.tag[2:0] == pending_tag && answered_in_ready);

  a_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {release_slice_valid, release_direct_valid}
  ));

endmodule

bind mgd_completion mgd_completion_chk u_completion_chk (
    .clk(clk),
    .rst_n(rst_n),
    .completion_valid(completion_valid),
    .completion_ready(completion_ready),
    .completion(completion),
    .result_valid(result_valid),
    .result(result),
    .pending_valid(pending_valid),
    .pending_id(pending_head.id),
    .pending_tag(pending_head.tag),
    .answered_in_ready(answered_in_ready),
    .release_slice_valid(release_slice_valid),
    .release_direct_valid(release_direct_valid)
);
