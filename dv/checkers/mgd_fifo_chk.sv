// Bound checker of mgd_fifo
module mgd_fifo_chk #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Control inputs known
  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_out_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_ready));
  a_in_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_data));

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !in_ready && !out_valid);

  // Occupancy
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(count) < DEPTH);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);
  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // Output held while stalled
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind mgd_fifo mgd_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count)
);
