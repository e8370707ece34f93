// Bound checker of mgd_dispatch_ready_list
module mgd_dispatch_ready_list_chk
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    append_valid,
    input logic                    out_valid,
    input logic                    out_ready,
    input logic [      CELL_W-1:0] out_head,
    input logic [LIST_COUNT_W-1:0] list_count,
    input logic                    pop_read,
    input logic                    read_pending,
    input logic                    staging_in_ready
);

  // Occupancy
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid && !pop_read |-> 32'(list_count) < CELLS);
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_read |-> list_count != '0);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> list_count == $past(
      list_count
  ) + LIST_COUNT_W'($past(
      append_valid
  )) - LIST_COUNT_W'($past(
      pop_read
  )));

  // One read in flight, and staging always has room for it
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> !pop_read);
  a_staging_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> staging_in_ready);

  // Output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_head
  ));

  // Cover points
  // Every slice's job queue takes its jobs from the list even while the
  // slice is closed, so the list reaches the buffer's packets less those
  // and the two in the staging queue at most
  c_list_near_capacity :
  cover property (@(posedge clk) disable iff (!rst_n)
      32'(list_count) >= CELLS - SLICES * JOB_QUEUE_DEPTH - 2);
  c_append_while_pop :
  cover property (@(posedge clk) disable iff (!rst_n) append_valid && pop_read);
  c_append_to_emptying_list :
  cover property (@(posedge clk) disable iff (!rst_n)
      append_valid && pop_read && (list_count == LIST_COUNT_W'(1)));

endmodule

bind mgd_dispatch_ready_list mgd_dispatch_ready_list_chk u_ready_list_chk (
    .clk(clk),
    .rst_n(rst_n),
    .append_valid(append_valid),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_head(out_head),
    .list_count(list_count),
    .pop_read(pop_read),
    .read_pending(read_pending_q),
    .staging_in_ready(staging_in_ready)
);
