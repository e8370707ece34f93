// Bound checker of mgd_buffer_writer
module mgd_buffer_writer_chk
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ingress_tvalid,
    input logic ingress_tready,
    input logic ingress_tlast,
    input logic in_frame_q,
    input logic write_valid_q,
    input logic beat_store,
    input logic alloc_take,
    input logic choice_found_q,
    input logic [BANKS-1:0] choice_bank_q,
    input logic [CELL_W:0] cells_used
);

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !ingress_tready);

  // The write never waits: a started frame is always taken, into a held cell
  a_frame_never_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q |-> ingress_tready);
  a_store_has_cell :
  assert property (@(posedge clk) disable iff (!rst_n) beat_store |-> write_valid_q);
  a_next_cell_taken :
  assert property (@(posedge clk) disable iff (!rst_n) beat_store && !ingress_tlast |-> alloc_take);

  // Stream input held while stalled
  a_ingress_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_tvalid && !ingress_tready |=> ingress_tvalid);

  // Bank chosen a cycle ahead
  a_choice_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      choice_bank_q
  ) && (choice_found_q == (choice_bank_q != '0)));

  a_cells_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(cells_used) <= CELLS);

  // Test plan cover points
  c_ingress_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) ingress_tvalid && !ingress_tready);
  // Sampled without disable, so that the cycle that enters reset is seen
  c_reset_mid_frame :
  cover property (@(posedge clk) !rst_n && $past(rst_n) && $past(in_frame_q));

endmodule

bind mgd_buffer_writer mgd_buffer_writer_chk u_buffer_writer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingress_tvalid(ingress_tvalid),
    .ingress_tready(ingress_tready),
    .ingress_tlast(ingress_tlast),
    .in_frame_q(in_frame_q),
    .write_valid_q(write_valid_q),
    .beat_store(beat_store),
    .alloc_take(alloc_take),
    .choice_found_q(choice_found_q),
    .choice_bank_q(choice_bank_q),
    .cells_used(cells_used)
);
