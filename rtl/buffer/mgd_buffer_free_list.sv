// Free cells of one packet buffer bank
//
// Cells not used since reset are handed out from a counter, and freed cells
// queue in a RAM. A prefetch queue in front holds cells ready for allocation,
// each with the generation it will carry, so the writer can take one every
// cycle. Generations live in their own RAM, are bumped at every allocation,
// and start at zero for a cell taken from the counter.
module mgd_buffer_free_list
  import mgd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   walker_list_push,
    input  logic [BANK_CELL_W-1:0] walker_list_index,
    output logic                   list_writer_kept,
    output logic                   list_writer_spare,
    input  logic                   writer_list_take,
    output logic [BANK_CELL_W-1:0] list_writer_index,
    output logic [  PKT_GEN_W-1:0] list_writer_gen,
    output logic [  BANK_CELL_W:0] list_free_count
);

  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam logic [BANK_CELL_W:0] ALL_CELLS = (BANK_CELL_W + 1)'(BANK_CELLS);

  typedef struct packed {
    logic [PKT_GEN_W-1:0]   gen;
    logic [BANK_CELL_W-1:0] index;
  } free_cell_t;

  logic [BANK_CELL_W:0] virgin_next_q;
  logic [BANK_CELL_W-1:0] queue_write_ptr_q;
  logic [BANK_CELL_W-1:0] queue_read_ptr_q;
  logic [BANK_CELL_W:0] queue_count_q;
  logic [BANK_CELL_W:0] free_count_q;
  logic [BANK_CELL_W:0] free_after_push;
  logic [BANK_CELL_W-1:0] queue_read_data_s1;
  logic [PKT_GEN_W-1:0] gen_read_data_s2;

  logic fetch_valid_s0;
  logic fetch_virgin_s0;
  logic fetch_valid_s1;
  logic fetch_virgin_s1;
  logic [BANK_CELL_W-1:0] fetch_index_s1;
  logic [BANK_CELL_W-1:0] fetch_cell_s1;
  logic fetch_valid_s2;
  logic fetch_virgin_s2;
  logic [BANK_CELL_W-1:0] fetch_index_s2;

  free_cell_t prefetch_in;
  free_cell_t prefetch_out;
  logic prefetch_in_ready;
  logic list_writer_valid;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic [PREFETCH_COUNT_W+1:0] prefetch_claimed;

  // Fetch issue
  assign prefetch_claimed = (PREFETCH_COUNT_W + 2)'(prefetch_count)
      + (PREFETCH_COUNT_W + 2)'(fetch_valid_s1) + (PREFETCH_COUNT_W + 2)'(fetch_valid_s2);
  assign fetch_virgin_s0 = (virgin_next_q != ALL_CELLS);
  assign fetch_valid_s0 = (fetch_virgin_s0 || (queue_count_q != '0))
      && (prefetch_claimed < (PREFETCH_COUNT_W + 2)'(PREFETCH_DEPTH));

  assign free_after_push = walker_list_push ? free_count_q + 1'b1 : free_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      virgin_next_q <= '0;
      queue_write_ptr_q <= '0;
      queue_read_ptr_q <= '0;
      queue_count_q <= '0;
      free_count_q <= ALL_CELLS;
      fetch_valid_s1 <= 1'b0;
      fetch_valid_s2 <= 1'b0;
    end else begin
      if (fetch_valid_s0 && fetch_virgin_s0) begin
        virgin_next_q <= virgin_next_q + 1'b1;
      end
      if (walker_list_push) begin
        queue_write_ptr_q <= queue_write_ptr_q + 1'b1;
      end
      if (fetch_valid_s0 && !fetch_virgin_s0) begin
        queue_read_ptr_q <= queue_read_ptr_q + 1'b1;
      end
      if (walker_list_push != (fetch_valid_s0 && !fetch_virgin_s0)) begin
        queue_count_q <= walker_list_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
      // The take comes late in the cycle, so it only picks between two
      // counts worked out ahead of it
      free_count_q   <= writer_list_take ? free_after_push - 1'b1 : free_after_push;
      fetch_valid_s1 <= fetch_valid_s0;
      fetch_valid_s2 <= fetch_valid_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_virgin_s1 <= 1'b0;
      fetch_virgin_s2 <= 1'b0;
    end else begin
      if (fetch_valid_s0) begin
        fetch_virgin_s1 <= fetch_virgin_s0;
      end
      if (fetch_valid_s1) begin
        fetch_virgin_s2 <= fetch_virgin_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_s0) begin
      fetch_index_s1 <= virgin_next_q[BANK_CELL_W-1:0];
    end
    if (fetch_valid_s1) begin
      fetch_index_s2 <= fetch_cell_s1;
    end
  end

  // Freed cell queue
  mgd_ram_1r1w #(
      .DEPTH(BANK_CELLS),
      .WIDTH(BANK_CELL_W)
  ) u_queue_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(fetch_valid_s0 && !fetch_virgin_s0),
      .read_addr(queue_read_ptr_q),
      .read_data(queue_read_data_s1),
      .write_en(walker_list_push),
      .write_addr(queue_write_ptr_q),
      .write_data(walker_list_index)
  );

  assign fetch_cell_s1 = fetch_virgin_s1 ? fetch_index_s1 : queue_read_data_s1;

  // Generations
  mgd_ram_1r1w #(
      .DEPTH(BANK_CELLS),
      .WIDTH(PKT_GEN_W)
  ) u_gen_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(fetch_valid_s1 && !fetch_virgin_s1),
      .read_addr(fetch_cell_s1),
      .read_data(gen_read_data_s2),
      .write_en(writer_list_take),
      .write_addr(prefetch_out.index),
      .write_data(prefetch_out.gen)
  );

  // Prefetch queue
  assign prefetch_in.index = fetch_index_s2;
  assign prefetch_in.gen   = fetch_virgin_s2 ? '0 : gen_read_data_s2 + 1'b1;

  mgd_fifo #(
      .DEPTH(PREFETCH_DEPTH),
      .WIDTH($bits(free_cell_t))
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fetch_valid_s2),
      .in_ready(prefetch_in_ready),
      .in_data(prefetch_in),
      .out_valid(list_writer_valid),
      .out_ready(writer_list_take),
      .out_data(prefetch_out),
      .count(prefetch_count)
  );

  // Cells held next cycle, if not taken from and if taken from
  logic prefetch_push;

  assign prefetch_push = fetch_valid_s2 && prefetch_in_ready;
  assign list_writer_kept = list_writer_valid || prefetch_push;
  assign list_writer_spare = (prefetch_count > PREFETCH_COUNT_W'(1)) || prefetch_push;

  assign list_writer_index = prefetch_out.index;
  assign list_writer_gen = prefetch_out.gen;
  assign list_free_count = free_count_q;

endmodule
