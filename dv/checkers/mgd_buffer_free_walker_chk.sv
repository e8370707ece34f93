// Bound checker of mgd_buffer_free_walker
module mgd_buffer_free_walker_chk
  import mgd_pkg::*;
#(
    localparam int unsigned CELL_COUNT_W = $clog2(MAX_PKT_CELLS + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    egress_walker_valid,
    input logic                    egress_walker_ready,
    input logic [      CELL_W-1:0] egress_walker_head,
    input logic                    drop_walker_valid,
    input logic                    drop_walker_ready,
    input logic [      CELL_W-1:0] drop_walker_head,
    input logic                    request_valid_s1,
    input logic                    queue_in_ready,
    input logic                    queue_pop,
    input logic [CELL_COUNT_W-1:0] queue_cells
);

  // Request handshakes
  a_egress_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_walker_valid && !egress_walker_ready |=> egress_walker_valid
      && $stable(
      egress_walker_head
  ));
  a_drop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_walker_valid && !drop_walker_ready |=> drop_walker_valid && $stable(
      drop_walker_head
  ));
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !egress_walker_ready && !drop_walker_ready);

  // Queue room and packet size
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) request_valid_s1 |-> queue_in_ready);
  a_cells_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> queue_cells != '0 && 32'(queue_cells) <= MAX_PKT_CELLS);

endmodule

bind mgd_buffer_free_walker mgd_buffer_free_walker_chk u_buffer_free_walker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .egress_walker_valid(egress_walker_valid),
    .egress_walker_ready(egress_walker_ready),
    .egress_walker_head(egress_walker_head),
    .drop_walker_valid(drop_walker_valid),
    .drop_walker_ready(drop_walker_ready),
    .drop_walker_head(drop_walker_head),
    .request_valid_s1(request_valid_s1),
    .queue_in_ready(queue_in_ready),
    .queue_pop(queue_pop),
    .queue_cells(queue_out.cells)
);
