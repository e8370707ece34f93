// Formal environment of one bank's free list
module free_list_formal
  import mgd_pkg::*;
(
    input logic                   clk,
    input logic                   walker_list_push,
    input logic [BANK_CELL_W-1:0] walker_list_index,
    input logic                   writer_list_take
);

  logic rst_n;
  logic started_q = 1'b0;
  logic list_writer_kept;
  logic list_writer_spare;
  logic [BANK_CELL_W-1:0] list_writer_index;
  logic [PKT_GEN_W-1:0] list_writer_gen;
  logic [BANK_CELL_W:0] list_free_count;

  // Reset in the first cycle only
  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  mgd_buffer_free_list u_list (
      .clk(clk),
      .rst_n(rst_n),
      .walker_list_push(walker_list_push),
      .walker_list_index(walker_list_index),
      .list_writer_kept(list_writer_kept),
      .list_writer_spare(list_writer_spare),
      .writer_list_take(writer_list_take),
      .list_writer_index(list_writer_index),
      .list_writer_gen(list_writer_gen),
      .list_free_count(list_free_count)
  );

  // Writer side: a take follows the kept or spare flag of the cycle before
  logic take_q;
  logic kept_q;
  logic spare_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q  <= 1'b0;
      kept_q  <= 1'b0;
      spare_q <= 1'b0;
    end else begin
      take_q  <= writer_list_take;
      kept_q  <= list_writer_kept;
      spare_q <= list_writer_spare;
    end
  end

  // Cells held by frames
  logic [BANK_CELLS-1:0] in_use_q;
  logic [ BANK_CELL_W:0] in_use_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
    end else begin
      if (writer_list_take) in_use_q[list_writer_index] <= 1'b1;
      if (walker_list_push) in_use_q[walker_list_index] <= 1'b0;
    end
  end

  always_comb begin
    in_use_count = '0;
    for (int unsigned slot = 0; slot < BANK_CELLS; slot++) begin
      in_use_count = in_use_count + (BANK_CELL_W + 1)'(in_use_q[slot]);
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!writer_list_take || (take_q ? spare_q : kept_q));
      assume (!walker_list_push || in_use_q[walker_list_index]);
      assume (!(walker_list_push && writer_list_take && walker_list_index == list_writer_index));
    end else begin
      assume (!writer_list_take && !walker_list_push);
    end
  end

  // Where each cell is: unused since reset, queued, in the fetch pipeline,
  // prefetched or held by a frame. Exactly one of them holds it.
  localparam int unsigned PREFETCH_DEPTH = 4;

  logic [BANK_CELLS-1:0][3:0] owners;

  always_comb begin
    for (int unsigned slot = 0; slot < BANK_CELLS; slot++) begin
      owners[slot] = 4'(in_use_q[slot]);
      if ((BANK_CELL_W + 1)'(slot) >= u_list.virgin_next_q) owners[slot] += 4'd1;
      for (int unsigned place = 0; place < BANK_CELLS; place++) begin
        if ((BANK_CELL_W + 1)'(place) < u_list.queue_count_q
            && u_list.u_queue_ram.mem[BANK_CELL_W'(u_list.queue_read_ptr_q + BANK_CELL_W'(place))]
            == BANK_CELL_W'(slot)) begin
          owners[slot] += 4'd1;
        end
      end
      if (u_list.fetch_valid_s1 && u_list.fetch_cell_s1 == BANK_CELL_W'(slot)) owners[slot] += 4'd1;
      if (u_list.fetch_valid_s2 && u_list.fetch_index_s2 == BANK_CELL_W'(slot))
        owners[slot] += 4'd1;
      for (int unsigned place = 0; place < PREFETCH_DEPTH; place++) begin
        if (3'(place) < u_list.u_prefetch.count_q
            && u_list.u_prefetch.mem[2'(u_list.u_prefetch.read_ptr_q + 2'(place))][BANK_CELL_W-1:0]
            == BANK_CELL_W'(slot)) begin
          owners[slot] += 4'd1;
        end
      end
    end
  end

  // A handed-out cell is free, and free plus used cells are all cells
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_take_when_valid : assert (!writer_list_take || u_list.list_writer_valid);
      a_take_unused : assert (!writer_list_take || !in_use_q[list_writer_index]);
      a_cells_conserved : assert (32'(list_free_count) + 32'(in_use_count) == BANK_CELLS);
    end
  end

  // Induction strengthening
  always_ff @(posedge clk) begin
    if (rst_n) begin
      i_one_owner : assert (owners == {BANK_CELLS{4'd1}});
      i_virgin_range : assert (32'(u_list.virgin_next_q) <= BANK_CELLS);
      i_queue_range : assert (32'(u_list.queue_count_q) <= BANK_CELLS);
      i_queue_pointers :
      assert (u_list.queue_write_ptr_q
          == u_list.queue_read_ptr_q + BANK_CELL_W'(u_list.queue_count_q));
      i_queue_read :
      assert (u_list.u_queue_ram.read_valid_q
          == (u_list.fetch_valid_s1 && !u_list.fetch_virgin_s1));
      i_prefetch_claimed :
      assert (32'(u_list.prefetch_count) + 32'(u_list.fetch_valid_s1)
          + 32'(u_list.fetch_valid_s2) <= PREFETCH_DEPTH);
      i_prefetch_pointers :
      assert (u_list.u_prefetch.write_ptr_q
          == u_list.u_prefetch.read_ptr_q + 2'(u_list.u_prefetch.count_q));
      i_prefetch_ready :
      assert (!u_list.u_prefetch.in_ready_q || (32'(u_list.u_prefetch.count_q) != PREFETCH_DEPTH));
      i_prefetch_room : assert (!u_list.fetch_valid_s2 || u_list.u_prefetch.in_ready_q);
      i_free_placed :
      assert (32'(list_free_count) == BANK_CELLS - 32'(u_list.virgin_next_q)
          + 32'(u_list.queue_count_q) + 32'(u_list.fetch_valid_s1) + 32'(u_list.fetch_valid_s2)
          + 32'(u_list.prefetch_count));
    end
  end

endmodule
