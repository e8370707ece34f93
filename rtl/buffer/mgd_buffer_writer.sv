// Packet buffer writer: admission and cell allocation
//
// The writer always holds the cell for the next ingress beat, taken ahead
// from a bank free list, so a beat is written the cycle it arrives and the
// stored next-cell pointer is the cell taken in that same cycle. Each new cell
// comes from a different bank than the previous one, sparing the banks whose
// urgent engine reads have waited longest, then preferring the fewest urgent
// reads and going round-robin from the bank after it. The choice is made one
// cycle ahead from the lists' state as it will be after this cycle, so the
// take itself only muxes registered values. A frame is admitted at its first
// beat only when the banks other than the two fullest could hold a
// maximum-size frame, so that three banks keep free cells to its end.
module mgd_buffer_writer
  import mgd_pkg::*;
#(
    localparam int unsigned CELL_COUNT_W   = $clog2(MAX_PKT_CELLS + 1),
    localparam int unsigned URGENT_COUNT_W = $clog2(SLICES + 1),
    localparam int unsigned LATE_LEVELS    = 3
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         ingress_tvalid,
    output logic                         ingress_tready,
    input  logic                         ingress_tlast,
    input  logic                         admit_enable,
    input  logic    [         BANKS-1:0] list_writer_kept,
    input  logic    [         BANKS-1:0] list_writer_spare,
    input  logic    [   BANK_CELL_W-1:0] list_writer_index       [      BANKS],
    input  logic    [     PKT_GEN_W-1:0] list_writer_gen         [      BANKS],
    input  logic    [         BANKS-1:0] list_writer_free,
    input  logic    [     BANK_CELL_W:0] list_free_count         [      BANKS],
    output logic    [         BANKS-1:0] writer_list_take,
    input  logic                         walker_writer_freed,
    input  logic    [URGENT_COUNT_W-1:0] reader_writer_urgent    [      BANKS],
    input  logic    [         BANKS-1:0] reader_writer_late      [LATE_LEVELS],
    output logic                         writer_bank_write_en,
    output logic    [        CELL_W-1:0] writer_bank_write_cell,
    output logic    [        CELL_W-1:0] writer_bank_write_next,
    output logic                         writer_count_write_en,
    output logic    [        CELL_W-1:0] writer_count_write_head,
    output logic    [  CELL_COUNT_W-1:0] writer_count_write_cells,
    output logic                         ingress_beat_valid,
    output pkt_id_t                      ingress_id,
    output logic    [          CELL_W:0] cells_used
);

  localparam logic [CELL_W:0] ADMIT_LIMIT = (CELL_W + 1)'(CELLS - MAX_PKT_CELLS);
  localparam logic [CELL_COUNT_W-1:0] FRAME_CELLS_MAX = CELL_COUNT_W'(MAX_PKT_CELLS);
  localparam int unsigned QUIET_LEVELS = 5;
  localparam int unsigned ADMIT_BANKS = 3;
  localparam int unsigned FREE_W = BANK_CELL_W + 1;
  localparam int unsigned FREE_SUM_W = FREE_W + BANK_W;
  localparam int unsigned HALF_BANKS = BANKS / 2;
  // A frame takes at most MAX_PKT_CELLS cells, the next head included. The
  // two register stages below miss the takes of the two cycles before the
  // frame start, and one more cell keeps a third bank holding a cell to the
  // end.
  localparam logic [FREE_SUM_W-1:0] SPREAD_CELLS = FREE_SUM_W'(MAX_PKT_CELLS + 3);

  typedef struct packed {
    logic [FREE_W-1:0] first;
    logic [FREE_W-1:0] second;
  } fullest_t;

  logic [CELL_W-1:0] write_cell_q;
  logic [PKT_GEN_W-1:0] write_gen_q;
  logic write_valid_q;
  logic [BANKS-1:0] last_bank_q;
  logic choice_found_q;
  logic [BANKS-1:0] choice_bank_q;
  logic choice_ready_q;
  logic in_frame_q;
  logic [CELL_COUNT_W-1:0] frame_cells_q;
  pkt_id_t head_id_q;
  logic [CELL_W:0] cells_used_q;
  logic banks_spread_q;
  fullest_t half_fullest_q[2];
  logic [FREE_SUM_W-1:0] half_free_q[2];
  logic room_spread_q;

  logic beat_accept;
  logic beat_store;
  logic alloc_needed;
  logic alloc_take;
  logic [BANK_W-1:0] alloc_bank;
  logic [BANK_CELL_W-1:0] alloc_index;
  logic [PKT_GEN_W-1:0] alloc_gen;
  logic [CELL_W-1:0] alloc_cell;
  logic [CELL_W:0] used_after_take;
  logic [CELL_W:0] used_after_hold;
  logic [BANKS-1:0] after_take[BANKS];
  logic [BANKS-1:0] after_hold[BANKS];
  logic [BANKS-1:0] taken_choice;
  logic [BANKS-1:0] held_choice;
  logic [BANKS-1:0] next_choice;
  logic [BANKS-1:0] next_last;
  logic next_repeat;
  logic next_found;
  logic next_wait;
  logic frame_needs_cell;
  logic [BANKS-1:0] banks_held_next;
  logic [BANK_W:0] banks_held_count;
  pkt_id_t write_id;
  logic [BANKS-1:0] quiet[QUIET_LEVELS];
  fullest_t half_tree[2][2*HALF_BANKS-1];
  logic [FREE_SUM_W-1:0] half_free[2];
  fullest_t fullest;
  logic [FREE_SUM_W-1:0] free_total;
  logic [FREE_SUM_W-1:0] free_fullest;

  // Two largest of two pairs of free counts
  function automatic fullest_t merge_fullest(fullest_t left, fullest_t right);
    fullest_t merged;
    if (left.first >= right.first) begin
      merged.first  = left.first;
      merged.second = (left.second >= right.first) ? left.second : right.first;
    end else begin
      merged.first  = right.first;
      merged.second = (right.second >= left.first) ? right.second : left.first;
    end
    return merged;
  endfunction

  // Beat acceptance
  // The total count is also tested on its own, current to the cycle, so the
  // reserve that keeps the write from waiting does not rest on the spread.
  assign ingress_tready = in_frame_q || (admit_enable && write_valid_q && banks_spread_q
      && room_spread_q && (cells_used_q <= ADMIT_LIMIT));
  assign beat_accept = ingress_tvalid && ingress_tready;
  // Beats past a maximum-size frame are taken from the stream but not
  // stored, so the admission reserve always covers the frame.
  assign beat_store = beat_accept && (frame_cells_q != FRAME_CELLS_MAX);

  // Take from the bank chosen last cycle
  // A choice that repeats the last bank while another bank has cells still
  // in its fetch pipeline is not taken for a head cell, and the frame start
  // waits a few cycles for that bank instead. Inside a frame the next cell is
  // needed now, so the repeat is taken.
  assign alloc_needed = beat_store || !write_valid_q;
  assign frame_needs_cell = beat_store && !ingress_tlast;
  assign alloc_take = alloc_needed && (choice_ready_q || (choice_found_q && frame_needs_cell));
  assign writer_list_take = alloc_take ? choice_bank_q : '0;

  always_comb begin
    alloc_bank  = '0;
    alloc_index = '0;
    alloc_gen   = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (choice_bank_q[bank]) begin
        alloc_bank  = alloc_bank | BANK_W'(bank);
        alloc_index = alloc_index | list_writer_index[bank];
        alloc_gen   = alloc_gen | list_writer_gen[bank];
      end
    end
  end

  assign alloc_cell = {alloc_bank, alloc_index};

  // Banks by urgent reads, quiet[level] holding at most level of them
  always_comb begin
    for (int unsigned level = 0; level < QUIET_LEVELS; level++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        quiet[level][bank] = (32'(reader_writer_urgent[bank]) <= level);
      end
    end
  end

  // Next choice, worked out for every possible last bank
  // The choice first spares the banks whose urgent reads have waited
  // longest, then goes to the banks with the fewest urgent reads, and among
  // them round-robin from the bank after the last one. Every urgent read on
  // the written bank waits one more cycle. Counting the reads alone would
  // keep writing a bank whose few reads are old whenever another bank has
  // more new ones, and its last reads would then wait past the bound. The
  // last bank itself is taken only when no other list holds a cell. Which
  // lists hold a cell next cycle is known now: list_writer_kept for a list
  // not taken from, list_writer_spare for the one taken from.
  for (genvar last = 0; last < BANKS; last++) begin : g_last
    logic [BANKS-1:0] others;
    logic [BANKS-1:0] spared;
    logic [BANKS-1:0] preferred;
    logic [BANKS-1:0] first_preferred;

    assign others = list_writer_kept & ~(BANKS'(1) << last);

    always_comb begin
      spared = others;
      for (int level = LATE_LEVELS - 1; level >= 0; level--) begin
        if ((others & ~reader_writer_late[level]) != '0)
          spared = others & ~reader_writer_late[level];
      end
      preferred = spared;
      for (int level = QUIET_LEVELS - 1; level >= 0; level--) begin
        if ((spared & quiet[level]) != '0) preferred = spared & quiet[level];
      end
    end

    always_comb begin
      first_preferred = '0;
      for (int unsigned step = 1; step < BANKS; step++) begin
        if (first_preferred == '0 && preferred[(last+step)%BANKS]) begin
          first_preferred[(last+step)%BANKS] = 1'b1;
        end
      end
    end

    assign after_take[last] = (others != '0) ? first_preferred
        : (BANKS'(list_writer_spare[last]) << last);
    assign after_hold[last] = (others != '0) ? first_preferred
        : (BANKS'(list_writer_kept[last]) << last);
  end

  always_comb begin
    taken_choice = '0;
    held_choice  = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (choice_bank_q[bank]) taken_choice = taken_choice | after_take[bank];
      if (last_bank_q[bank]) held_choice = held_choice | after_hold[bank];
    end
  end

  assign next_choice = alloc_take ? taken_choice : held_choice;
  assign next_last = alloc_take ? choice_bank_q : last_bank_q;

  // Whether a choice exists and whether it repeats the last bank, worked out
  // apart from next_choice so that the urgent reads only reach the bank bits
  assign next_repeat = (list_writer_kept & ~next_last) == '0;
  assign next_found = !next_repeat || (alloc_take ? ((list_writer_spare & choice_bank_q) != '0)
      : ((list_writer_kept & last_bank_q) != '0));
  assign next_wait = next_repeat && ((list_writer_free & ~next_last) != '0);

  // Banks holding cells next cycle, counting the chosen bank as taken from
  always_comb begin
    banks_held_next  = (list_writer_kept & ~choice_bank_q) | (list_writer_spare & choice_bank_q);
    banks_held_count = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      banks_held_count += (BANK_W + 1)'(banks_held_next[bank]);
    end
  end

  // Free cells outside the two fullest banks
  // Each half of the banks is reduced to its two fullest counts and its
  // total in one cycle, and the halves are merged in the next.
  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      half_free[half] = '0;
      for (int unsigned bank = 0; bank < HALF_BANKS; bank++) begin
        half_tree[half][HALF_BANKS-1+bank].first  = list_free_count[half*HALF_BANKS+bank];
        half_tree[half][HALF_BANKS-1+bank].second = '0;
        half_free[half] += FREE_SUM_W'(list_free_count[half*HALF_BANKS+bank]);
      end
      for (int node = HALF_BANKS - 2; node >= 0; node--) begin
        half_tree[half][node] = merge_fullest(half_tree[half][2*node+1], half_tree[half][2*node+2]);
      end
    end
  end

  assign fullest = merge_fullest(half_fullest_q[0], half_fullest_q[1]);
  assign free_total = half_free_q[0] + half_free_q[1];
  assign free_fullest = FREE_SUM_W'(fullest.first) + FREE_SUM_W'(fullest.second);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_fullest_q <= '{default: '0};
      half_free_q <= '{default: '0};
      room_spread_q <= 1'b0;
    end else begin
      for (int unsigned half = 0; half < 2; half++) begin
        half_fullest_q[half] <= half_tree[half][0];
        half_free_q[half] <= half_free[half];
      end
      room_spread_q <= (free_total - free_fullest) >= SPREAD_CELLS;
    end
  end

  // Cell count for both outcomes of the take, which comes late in the cycle
  assign used_after_take = walker_writer_freed ? cells_used_q : cells_used_q + 1'b1;
  assign used_after_hold = walker_writer_freed ? cells_used_q - 1'b1 : cells_used_q;

  // Held cell and frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      last_bank_q <= BANKS'(1);
      choice_found_q <= 1'b0;
      choice_bank_q <= '0;
      choice_ready_q <= 1'b0;
      in_frame_q <= 1'b0;
      frame_cells_q <= '0;
      cells_used_q <= '0;
      banks_spread_q <= 1'b0;
    end else begin
      if (alloc_take) begin
        write_valid_q <= 1'b1;
        last_bank_q   <= choice_bank_q;
      end else if (beat_store) begin
        write_valid_q <= 1'b0;
      end
      choice_found_q <= next_found;
      choice_bank_q  <= next_choice;
      choice_ready_q <= next_found && !next_wait;
      if (beat_accept) begin
        in_frame_q <= !ingress_tlast;
      end
      if (beat_accept) begin
        if (ingress_tlast) begin
          frame_cells_q <= '0;
        end else if (beat_store) begin
          frame_cells_q <= frame_cells_q + 1'b1;
        end
      end
      cells_used_q   <= alloc_take ? used_after_take : used_after_hold;
      banks_spread_q <= (32'(banks_held_count) >= ADMIT_BANKS);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      write_cell_q <= alloc_cell;
      write_gen_q  <= alloc_gen;
    end
    if (beat_accept && !in_frame_q) begin
      head_id_q <= write_id;
    end
  end

  assign write_id.gen = write_gen_q;
  assign write_id.head = write_cell_q;

  // Bank write
  assign writer_bank_write_en = beat_store;
  assign writer_bank_write_cell = write_cell_q;
  assign writer_bank_write_next = alloc_cell;

  // Cell count at the frame end
  assign writer_count_write_en = beat_accept && ingress_tlast;
  assign writer_count_write_head = in_frame_q ? head_id_q.head : write_cell_q;
  assign writer_count_write_cells = beat_store ? frame_cells_q + 1'b1 : frame_cells_q;

  // Outputs
  assign ingress_beat_valid = beat_accept;
  assign ingress_id = in_frame_q ? head_id_q : write_id;
  assign cells_used = cells_used_q;

endmodule
