// Bound checker of mgd_flow_index: the table sweep against lookups
module mgd_flow_index_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               sweep_read,
    input logic               lookup_read,
    input logic               sweep_commit,
    input logic               install_write,
    input logic               row_in_i2,
    input logic               lock,
    input logic               i1_in_locked_row,
    input logic               i1_advance,
    input index_entry_t       committed_entry,
    input index_entry_t       probed_entry,
    input logic               give_back,
    input logic               spare_pop,
    input logic         [1:0] spare_valid
);

  // A record given back always finds a spare place
  a_spare_room :
  assert property (@(posedge clk) disable iff (!rst_n) give_back && !spare_pop |-> !spare_valid[1]);

  // Lookups always win the read port
  a_sweep_read_spare :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_read |-> !lookup_read);

  // The commit never meets an install's row write, nor an op of its row in I2
  a_commit_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_commit |-> !install_write);
  a_commit_row_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_commit |-> !row_in_i2);

  // An op of the locked row stays in I1
  a_lock_holds :
  assert property (@(posedge clk) disable iff (!rst_n) lock && i1_in_locked_row |-> !i1_advance);

  // The entry freed is the one the sweep probed
  a_commit_probed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_commit |-> committed_entry == probed_entry && probed_entry.valid);

endmodule

bind mgd_flow_index mgd_flow_index_chk u_flow_index_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_read(sweep_read),
    .lookup_read(bank_read_en),
    .sweep_commit(sweep_commit),
    .install_write(write.row_valid),
    .row_in_i2(row_in_i2),
    .lock(lock_q),
    .i1_in_locked_row(i1_valid_q && i1_op_q.tracked &&
                      (sweep_right ? i1_op_q.right_row : i1_op_q.left_row) == sweep_row),
    .i1_advance(i1_advance),
    .committed_entry(lock_data_q[sweep_slot]),
    .probed_entry(probe_entry_q),
    .give_back(give_back),
    .spare_pop(u_pool.spare_pop),
    .spare_valid(u_pool.spare_valid_q)
);
