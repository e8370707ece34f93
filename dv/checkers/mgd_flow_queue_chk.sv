// Bound checker of mgd_flow_queue
module mgd_flow_queue_chk
  import mgd_pkg::*;
#(
    parameter  int unsigned DEPTH   = CELLS,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    desc_valid,
    input logic                    desc_ready,
    input logic                    tracker_desc_valid,
    input logic                    tracker_desc_ready,
    input pkt_desc_t               tracker_desc,
    input logic                    tracker_desc_scan,
    input logic                    out_push,
    input logic                    out_in_ready,
    input logic      [        2:0] out_count,
    input logic                    read_s1,
    input logic                    read_s2,
    input logic      [COUNT_W-1:0] ram_count,
    input logic      [COUNT_W-1:0] count
);

  // Closed in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !desc_ready && !tracker_desc_valid);

  // Every queued packet holds a buffer cell, and admission keeps a frame's
  // worth of cells free, so the queue never fills
  a_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) < DEPTH);
  a_push_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && desc_valid |-> desc_ready);

  // Occupancy: RAM entries, reads in flight and the output queue
  a_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(ram_count) + 32'(read_s1) + 32'(read_s2) + 32'(out_count));

  // The read credit keeps room in the output queue
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracker_desc_valid && !tracker_desc_ready |=> tracker_desc_valid && $stable(
      {tracker_desc_scan, tracker_desc}
  ));

  c_queue_deep :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(count) > 64);

endmodule

bind mgd_flow_queue mgd_flow_queue_chk #(
    .DEPTH(DEPTH)
) u_flow_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .tracker_desc_valid(tracker_desc_valid),
    .tracker_desc_ready(tracker_desc_ready),
    .tracker_desc(tracker_desc),
    .tracker_desc_scan(tracker_desc_scan),
    .out_push(out_push),
    .out_in_ready(out_in_ready),
    .out_count(out_count),
    .read_s1(read_s1_q),
    .read_s2(read_s2_q),
    .ram_count(ram_count_q),
    .count(count_q)
);
