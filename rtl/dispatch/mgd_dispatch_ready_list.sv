// Ready list of packets whose flow has nothing in scan, oldest first
//
// The list is threaded through a next-cell RAM indexed by head cell, and each
// packet's list entry sits in a second RAM at the same index, so the list
// holds every packet the buffer can hold and cannot fill before it. A pop
// reads both RAMs at the list head and lands in a two-entry staging FIFO one
// cycle later. The next pop waits for the new head from the next-cell RAM, so
// the list gives one packet every two cycles.
module mgd_dispatch_ready_list
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            append_valid,
    input  logic         [      CELL_W-1:0] append_head,
    input  ready_entry_t                    append_entry,
    output logic                            out_valid,
    input  logic                            out_ready,
    output logic         [      CELL_W-1:0] out_head,
    output ready_entry_t                    out_entry,
    output logic         [LIST_COUNT_W-1:0] list_count
);

  localparam int unsigned ENTRY_W = $bits(ready_entry_t);
  localparam int unsigned STAGING_DEPTH = 2;
  localparam int unsigned STAGING_COUNT_W = $clog2(STAGING_DEPTH + 1);

  logic [LIST_COUNT_W-1:0] list_count_q;
  logic [CELL_W-1:0] list_head_q;
  logic [CELL_W-1:0] list_tail_q;
  logic pop_read;
  logic list_empty_after_pop;
  logic read_pending_q;
  logic read_follow_q;
  logic [CELL_W-1:0] read_head_q;

  ready_entry_t entry_read_data;
  logic [CELL_W-1:0] next_read_data;

  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved before the read, the checker watches it
  logic staging_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CELL_W+ENTRY_W-1:0] staging_out;
  logic [STAGING_COUNT_W-1:0] staging_count;

  // Pop: one read in flight, and room for it in staging
  assign pop_read = (list_count_q != '0) && !read_pending_q && (32'(staging_count) < STAGING_DEPTH);
  assign list_empty_after_pop = (list_count_q == LIST_COUNT_W'(pop_read));

  // Job fields and next-cell links
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(ENTRY_W)
  ) u_entry_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(pop_read),
      .read_addr(list_head_q),
      .read_data(entry_read_data),
      .write_en(append_valid),
      .write_addr(append_head),
      .write_data(append_entry)
  );

  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_next_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(pop_read),
      .read_addr(list_head_q),
      .read_data(next_read_data),
      .write_en(append_valid && !list_empty_after_pop),
      .write_addr(list_tail_q),
      .write_data(append_head)
  );

  // List pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count_q   <= '0;
      read_pending_q <= 1'b0;
      read_follow_q  <= 1'b0;
    end else begin
      list_count_q   <= list_count_q + LIST_COUNT_W'(append_valid) - LIST_COUNT_W'(pop_read);
      read_pending_q <= pop_read;
      read_follow_q  <= pop_read && (list_count_q > LIST_COUNT_W'(1));
    end
  end

  // A packet appended to a list that is empty, or empties with this pop,
  // becomes the head at once. Otherwise the head moves to the next-cell read
  // of the popped packet in the following cycle.
  always_ff @(posedge clk) begin
    if (append_valid && list_empty_after_pop) begin
      list_head_q <= append_head;
    end else if (read_follow_q) begin
      list_head_q <= next_read_data;
    end
  end

  always_ff @(posedge clk) begin
    if (append_valid) begin
      list_tail_q <= append_head;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_read) begin
      read_head_q <= list_head_q;
    end
  end

  // Staging
  mgd_fifo #(
      .DEPTH(STAGING_DEPTH),
      .WIDTH(CELL_W + ENTRY_W)
  ) u_staging (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_pending_q),
      .in_ready(staging_in_ready),
      .in_data({read_head_q, entry_read_data}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(staging_out),
      .count(staging_count)
  );

  assign out_head   = staging_out[CELL_W+ENTRY_W-1:ENTRY_W];
  assign out_entry  = ready_entry_t'(staging_out[ENTRY_W-1:0]);
  assign list_count = list_count_q;

endmodule
