// Bound checker of mgd_engine_queue
module mgd_engine_queue_chk #(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic               out_offer,
    input logic               out_in_ready,
    input logic               read_pending_q,
    input logic [        2:0] out_count,
    input logic [COUNT_W-1:0] stored_q,
    input logic [COUNT_W-1:0] count
);

  // The output queue is filled by credit and never refuses an entry
  a_out_offer_taken :
  assert property (@(posedge clk) disable iff (!rst_n) out_offer |-> out_in_ready);

  // Every entry is in the RAM, on its way out of it or in the output queue
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(stored_q) + 32'(read_pending_q) + 32'(out_count));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (out_count != '0));
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !in_ready && !out_valid);
  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_out_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_ready));

endmodule

bind mgd_engine_queue mgd_engine_queue_chk #(
    .DEPTH(DEPTH)
) u_mgd_engine_queue_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .out_valid     (out_valid),
    .out_ready     (out_ready),
    .out_offer     (read_pending_q || (push && bypass)),
    .out_in_ready  (out_in_ready),
    .read_pending_q(read_pending_q),
    .out_count     (out_count),
    .stored_q      (stored_q),
    .count         (count)
);
