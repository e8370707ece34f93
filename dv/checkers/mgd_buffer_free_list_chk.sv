// Bound checker of mgd_buffer_free_list
module mgd_buffer_free_list_chk
  import mgd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   walker_list_push,
    input logic                   list_writer_valid,
    input logic                   writer_list_take,
    input logic [  BANK_CELL_W:0] list_free_count,
    input logic                   fetch_valid_s2,
    input logic                   prefetch_in_ready,
    input logic [  BANK_CELL_W:0] virgin_next_q,
    input logic [  BANK_CELL_W:0] queue_count_q,
    input logic                   fetch_valid_s1,
    input logic [            2:0] prefetch_count,
    input logic [BANK_CELL_W-1:0] walker_list_index,
    input logic [BANK_CELL_W-1:0] list_writer_index
);

  a_take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) writer_list_take |-> list_writer_valid);
  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid_s2 |-> prefetch_in_ready);
  a_push_below_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_list_push |-> 32'(list_free_count) < BANK_CELLS);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(list_free_count) <= BANK_CELLS);
  // Every free cell is unused since reset, queued, in the fetch pipeline or prefetched
  a_free_cells_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(list_free_count) == BANK_CELLS - 32'(virgin_next_q) + 32'(queue_count_q)
      + 32'(fetch_valid_s1) + 32'(fetch_valid_s2) + 32'(prefetch_count));
  a_valid_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n) list_writer_valid |-> list_free_count != '0);

  // Cells held by frames, from the takes and the walker's returns
  logic [BANK_CELLS-1:0] cell_used_q;
  logic [ BANK_CELL_W:0] used_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_used_q  <= '0;
      used_count_q <= '0;
    end else begin
      if (writer_list_take) cell_used_q[list_writer_index] <= 1'b1;
      if (walker_list_push) cell_used_q[walker_list_index] <= 1'b0;
      if (writer_list_take != walker_list_push) begin
        used_count_q <= writer_list_take ? used_count_q + 1'b1 : used_count_q - 1'b1;
      end
    end
  end

  // A cell is handed out only while no frame holds it, and free plus held is every cell
  a_take_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_list_take |-> !cell_used_q[list_writer_index]);
  a_return_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_list_push |-> cell_used_q[walker_list_index]);
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(list_free_count) + 32'(used_count_q) == BANK_CELLS);

endmodule

bind mgd_buffer_free_list mgd_buffer_free_list_chk u_buffer_free_list_chk (
    .clk(clk),
    .rst_n(rst_n),
    .walker_list_push(walker_list_push),
    .list_writer_valid(list_writer_valid),
    .writer_list_take(writer_list_take),
    .list_free_count(list_free_count),
    .fetch_valid_s2(fetch_valid_s2),
    .prefetch_in_ready(prefetch_in_ready),
    .virgin_next_q(virgin_next_q),
    .queue_count_q(queue_count_q),
    .fetch_valid_s1(fetch_valid_s1),
    .prefetch_count(prefetch_count),
    .walker_list_index(walker_list_index),
    .list_writer_index(list_writer_index)
);
