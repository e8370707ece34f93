// Alert record queue rules
module mgd_alert_queue_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] stored_q,
    input logic                       read_pending_q
);

  // The head holds until popped
  a_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Never past the depth, and ready only with room
  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(stored_q) <= DEPTH);
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> 32'(stored_q) < DEPTH);

  // A read lands in an empty head
  a_read_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> !out_valid);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !in_ready && !out_valid);

endmodule

bind mgd_alert_queue mgd_alert_queue_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_mgd_alert_queue_chk (.*);
