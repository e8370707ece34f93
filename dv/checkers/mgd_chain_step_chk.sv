// Bound checker of mgd_chain_step
module mgd_chain_step_chk #(
    parameter int unsigned EPOCH_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic step_valid,
    input logic [EPOCH_W-1:0] step_epoch,
    input logic preload,
    input logic valid_q,
    input logic take_q,
    input logic [EPOCH_W-1:0] epoch_q,
    input logic state_valid_q,
    input logic write_valid,
    input logic [EPOCH_W-1:0] write_epoch
);

  // A start state only comes with the first step of a packet
  a_preload_with_step :
  assert property (@(posedge clk) disable iff (!rst_n) preload |-> step_valid);

  // Controls and the root bit are known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {step_valid, preload, valid_q, take_q, state_valid_q, write_valid}
  ));

  // Continuation rows go only into an epoch that no step uses, because a
  // write takes the RAM port from the read of the next step's row
  a_write_idle_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> !(step_valid && (step_epoch == write_epoch)) &&
      !(valid_q && (epoch_q == write_epoch)));

endmodule

bind mgd_chain_step mgd_chain_step_chk #(
    .EPOCH_W(EPOCH_W)
) u_mgd_chain_step_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .step_valid   (step_valid),
    .step_epoch   (step_epoch),
    .preload      (preload),
    .valid_q      (valid_q),
    .take_q       (take_q),
    .epoch_q      (epoch_q),
    .state_valid_q(state_q.valid),
    .write_valid  (write_valid),
    .write_epoch  (write_epoch)
);
