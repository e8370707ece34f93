// Packet free walker of the packet buffer
//
// Egress and the drop path each free a whole packet by its head cell. The
// walker looks up the packet's cell count, then follows its chain through a
// private copy of the next-cell pointers and returns one cell per cycle to
// its bank's free list, so freeing never takes a bank read slot.
module mgd_buffer_free_walker
  import mgd_pkg::*;
#(
    localparam int unsigned CELL_COUNT_W = $clog2(MAX_PKT_CELLS + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    egress_walker_valid,
    output logic                    egress_walker_ready,
    input  logic [      CELL_W-1:0] egress_walker_head,
    input  logic                    drop_walker_valid,
    output logic                    drop_walker_ready,
    input  logic [      CELL_W-1:0] drop_walker_head,
    input  logic                    writer_walker_link_en,
    input  logic [      CELL_W-1:0] writer_walker_link_cell,
    input  logic [      CELL_W-1:0] writer_walker_link_next,
    input  logic                    writer_walker_count_en,
    input  logic [      CELL_W-1:0] writer_walker_count_head,
    input  logic [CELL_COUNT_W-1:0] writer_walker_count_cells,
    output logic                    walker_list_push,
    output logic [      CELL_W-1:0] walker_list_cell
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [CELL_COUNT_W-1:0] cells;
    logic [CELL_W-1:0]       head;
  } free_job_t;

  logic enable_q;
  logic request_turn_q;
  logic request_drop;
  logic request_accept;
  logic request_valid_s1;
  logic [CELL_W-1:0] request_head_s0;
  logic [CELL_W-1:0] request_head_s1;
  logic [CELL_COUNT_W-1:0] count_read_data_s1;
  free_job_t queue_in;
  free_job_t queue_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the request credit keeps the queue from filling, checked by the checker
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_out_valid;
  logic queue_pop;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  logic walk_active_q;
  logic walk_from_link_q;
  logic [CELL_W-1:0] walk_cell_q;
  logic [CELL_COUNT_W-1:0] walk_left_q;
  logic [CELL_W-1:0] walk_cell;
  logic [CELL_W-1:0] link_read_data;
  logic walk_done;

  // Request choice, alternating when both ask
  assign request_drop = drop_walker_valid && (!egress_walker_valid || request_turn_q);
  assign request_accept = enable_q && (egress_walker_valid || drop_walker_valid)
      && ((QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(request_valid_s1)
          < (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH));
  assign request_head_s0 = request_drop ? drop_walker_head : egress_walker_head;
  assign egress_walker_ready = request_accept && !request_drop;
  assign drop_walker_ready = request_accept && request_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      request_turn_q <= 1'b0;
      request_valid_s1 <= 1'b0;
    end else begin
      enable_q <= 1'b1;
      if (request_accept) begin
        request_turn_q <= !request_drop;
      end
      request_valid_s1 <= request_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (request_accept) begin
      request_head_s1 <= request_head_s0;
    end
  end

  // Cell counts per head
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_COUNT_W)
  ) u_count_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(request_accept),
      .read_addr(request_head_s0),
      .read_data(count_read_data_s1),
      .write_en(writer_walker_count_en),
      .write_addr(writer_walker_count_head),
      .write_data(writer_walker_count_cells)
  );

  assign queue_in.head  = request_head_s1;
  assign queue_in.cells = count_read_data_s1;

  mgd_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(free_job_t))
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_valid_s1),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data(queue_out),
      .count(queue_count)
  );

  // Chain walk
  assign walk_cell = walk_from_link_q ? link_read_data : walk_cell_q;
  assign walk_done = walk_active_q && (walk_left_q <= CELL_COUNT_W'(1));
  assign queue_pop = queue_out_valid && (!walk_active_q || walk_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_from_link_q <= 1'b0;
      walk_left_q <= '0;
    end else begin
      if (queue_pop) begin
        walk_active_q <= 1'b1;
        walk_from_link_q <= 1'b0;
        walk_left_q <= queue_out.cells;
      end else if (walk_done) begin
        walk_active_q <= 1'b0;
        walk_from_link_q <= 1'b0;
      end else if (walk_active_q) begin
        walk_from_link_q <= 1'b1;
        walk_left_q <= walk_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      walk_cell_q <= queue_out.head;
    end
  end

  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_link_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(walk_active_q && !walk_done),
      .read_addr(walk_cell),
      .read_data(link_read_data),
      .write_en(writer_walker_link_en),
      .write_addr(writer_walker_link_cell),
      .write_data(writer_walker_link_next)
  );

  assign walker_list_push = walk_active_q;
  assign walker_list_cell = walk_cell;

endmodule
