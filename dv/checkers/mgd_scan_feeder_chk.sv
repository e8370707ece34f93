// Bound checker of mgd_scan_feeder
module mgd_scan_feeder_chk
  import mgd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_valid,
    input logic                 job_ready,
    input logic                 buffer_read_valid,
    input logic [   CELL_W-1:0] buffer_read_cell,
    input logic                 buffer_read_ready,
    input logic                 buffer_data_valid,
    input logic                 arrive_valid,
    input logic [          3:0] stream_reads_q,
    input logic                 queue_pop,
    input logic [PKT_LEN_W-1:0] queue_payload_offset,
    input logic [PKT_LEN_W-1:0] queue_payload_len,
    input logic                 scan_active_q,
    input logic                 scan_last,
    input logic [  PKT_LEN_W:0] scan_remaining_q,
    input logic [          5:0] scan_offset_q,
    input logic [          8:0] scan_cells_left_q,
    input logic [          8:0] scan_stream_cells,
    input logic [          3:0] slot_count_q,
    input logic [          3:0] held_cells,
    input logic [          2:0] walk_busy,
    input logic [          5:0] walk_rank,
    input logic                 link_to_waiting,
    input logic                 fold_arrive,
    input logic                 window_end_kept,
    input logic                 cell_push,
    input logic [          1:0] cell_pop_count,
    input logic [          9:0] lookahead_q,
    input logic                 scan_first,
    input logic                 scan_keep,
    input logic                 scan_forward,
    input logic [          1:0] scan_carry_count,
    input logic [          1:0] tail_count
);

  localparam int unsigned CELL_SLOTS = 8;
  localparam int unsigned WINDOW = 7;
  localparam int unsigned WALKERS = 3;

  logic [6:0] bytes_needed;
  logic [6:0] window_end;
  logic scan_starved;

  // Cells the current window reads from
  assign bytes_needed = (scan_remaining_q > (PKT_LEN_W + 1)'(WINDOW)) ? 7'(WINDOW) :
      7'(scan_remaining_q);
  assign window_end = 7'(scan_offset_q) + bytes_needed;
  assign scan_starved = scan_active_q && (scan_stream_cells != '0) &&
      ((slot_count_q == '0) || ((window_end > 7'(CELL_BYTES)) && (slot_count_q < 4'd2)));

  // The scan never waits for a cell
  a_never_starved :
  assert property (@(posedge clk) disable iff (!rst_n) !scan_starved);

  // While a packet still has cells to come, twelve cycles of its data are queued
  a_lookahead_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_active_q && (scan_cells_left_q > 9'(slot_count_q)) |->
      32'(lookahead_q) >= 12 * LANES);

  // Cell queue
  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_count_q) <= CELL_SLOTS);
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_push |-> (32'(slot_count_q) + 32'(held_cells) + 1 - 32'(cell_pop_count)) <= CELL_SLOTS);
  a_pop_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(cell_pop_count) <= slot_count_q);
  a_last_pops_rest :
  assert property (@(posedge clk) disable iff (!rst_n) scan_last |-> scan_cells_left_q <= 9'd2);
  a_lookahead_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(lookahead_q) <= 32'(slot_count_q) * CELL_BYTES);

  // Every read returns with its tag, and cells in flight have their slots
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_valid == buffer_data_valid);
  a_slots_with_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(slot_count_q) + 32'(held_cells) + 32'(stream_reads_q) <= CELL_SLOTS);

  // Busy walks hold the ranks from 0 up, each its own
  logic ranks_dense;

  always_comb begin
    int busy;
    busy = 0;
    ranks_dense = 1'b1;
    for (int w = 0; w < WALKERS; w++) begin
      busy += int'(walk_busy[w]);
    end
    for (int w = 0; w < WALKERS; w++) begin
      if (walk_busy[w] && (int'(walk_rank[2*w+:2]) >= busy)) ranks_dense = 1'b0;
      for (int v = 0; v < w; v++) begin
        if (walk_busy[w] && walk_busy[v] && (walk_rank[2*w+:2] == walk_rank[2*v+:2]))
          ranks_dense = 1'b0;
      end
    end
  end

  a_ranks_dense :
  assert property (@(posedge clk) disable iff (!rst_n) ranks_dense);

  // Every link goes back to a walk that waits for it, and no cell is held
  // apart from the scan once every walk is done and every read is in
  a_link_to_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_data_valid |-> link_to_waiting);
  a_window_end_kept :
  assert property (@(posedge clk) disable iff (!rst_n) window_end_kept);
  a_held_cells_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_busy == '0) && (stream_reads_q == '0) |-> held_cells == '0);
  c_fold_with_held :
  cover property (@(posedge clk) disable iff (!rst_n) fold_arrive && (held_cells != '0));

  // Read request held until granted
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_read_valid && !buffer_read_ready |=> buffer_read_valid && $stable(
      buffer_read_cell
  ));
  a_read_cell_known :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_read_valid |-> !$isunknown(
      buffer_read_cell
  ));

  // Carried bytes overwrite header bytes, so the payload never starts at byte 0 to 2
  a_offset_covers_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop && (queue_payload_len != '0) |-> queue_payload_offset >= PKT_LEN_W'(CARRY_BYTES));

  // A forwarded packet carries as many bytes as the last kept tail holds. The
  // count was worked out at the job input, the tail is taken at the window.
  logic kept_valid_q;
  logic [1:0] kept_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid_q <= 1'b0;
      kept_count_q <= '0;
    end else if (scan_last && scan_keep) begin
      kept_valid_q <= 1'b1;
      kept_count_q <= tail_count;
    end
  end

  a_forward_after_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_active_q && scan_first && scan_forward |-> kept_valid_q);
  a_forward_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_active_q && scan_first && scan_forward |-> scan_carry_count == kept_count_q);

  // The lanes' saved states are registered, so a forwarded packet never
  // starts right behind the last window of a kept packet
  a_forward_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_last && scan_keep |=> !(scan_active_q && scan_first && scan_forward));

  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(job_valid));
  a_job_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !job_ready);

endmodule

bind mgd_scan_feeder mgd_scan_feeder_chk u_mgd_scan_feeder_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .job_valid           (job_valid),
    .job_ready           (job_ready),
    .buffer_read_valid   (buffer_read_valid),
    .buffer_read_cell    (buffer_read_cell),
    .buffer_read_ready   (buffer_read_ready),
    .buffer_data_valid   (buffer_data_valid),
    .arrive_valid        (arrive_valid),
    .stream_reads_q      (stream_reads_q),
    .queue_pop           (queue_pop),
    .queue_payload_offset(queue_out.job.payload_offset),
    .queue_payload_len   (queue_out.job.payload_len),
    .scan_active_q       (scan_active_q),
    .scan_last           (scan_last),
    .scan_remaining_q    (scan_remaining_q),
    .scan_offset_q       (scan_offset_q),
    .scan_cells_left_q   (scan_cells_left_q),
    .scan_stream_cells   (scan_desc_q.stream_cells),
    .slot_count_q        (slot_count_q),
    .held_cells          (tier_cells_q[0] + tier_cells_q[1]),
    .walk_busy           (walk_busy),
    .walk_rank           (walk_rank_q),
    .link_to_waiting     (!arrive_tag.link || (walk_state_q[arrive_tag.walker] == WALK_WAIT)),
    .fold_arrive         (cell_push && arrive_tag.fold),
    .window_end_kept     (read_row_next_q == read_ticket_q[TICKET_W-1:SLOT_W] + 1'b1),
    .cell_push           (cell_push),
    .cell_pop_count      (cell_pop_count),
    .lookahead_q         (lookahead_q),
    .scan_first          (scan_position_q == '0),
    .scan_keep           (scan_keep_q),
    .scan_forward        (scan_forward_q),
    .scan_carry_count    (scan_desc_q.carry_count),
    .tail_count          (tail_next.byte_count)
);
