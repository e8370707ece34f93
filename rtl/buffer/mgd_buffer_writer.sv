// Packet buffer writer: admission and cell allocation
//
// The writer always holds the cell for the next ingress beat, taken ahead
// from a bank free list, so a beat is written the cycle it arrives and the
// stored next-cell pointer is the cell taken in that same cycle. The bank of
// the held cell is reserved for the write, and each new cell comes from a
// different bank than the previous one, chosen round-robin from a rotating
// preferred bank. A frame is admitted at its first beat only when every beat
// of a maximum-size frame can be given a cell.
module mgd_buffer_writer
  import mgd_pkg::*;
#(
    localparam int unsigned CELL_COUNT_W = $clog2(MAX_PKT_CELLS + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ingress_tvalid,
    output logic                       ingress_tready,
    input  logic                       ingress_tlast,
    input  logic                       admit_enable,
    input  logic    [       BANKS-1:0] list_writer_valid,
    input  logic    [ BANK_CELL_W-1:0] list_writer_index       [BANKS],
    input  logic    [   PKT_GEN_W-1:0] list_writer_gen         [BANKS],
    output logic    [       BANKS-1:0] writer_list_take,
    input  logic                       walker_writer_freed,
    output logic                       writer_bank_write_en,
    output logic    [      CELL_W-1:0] writer_bank_write_cell,
    output logic    [      CELL_W-1:0] writer_bank_write_next,
    output logic                       writer_count_write_en,
    output logic    [      CELL_W-1:0] writer_count_write_head,
    output logic    [CELL_COUNT_W-1:0] writer_count_write_cells,
    output logic                       ingress_beat_valid,
    output pkt_id_t                    ingress_id,
    output logic    [        CELL_W:0] cells_used
);

  localparam logic [CELL_W:0] ADMIT_LIMIT = (CELL_W + 1)'(CELLS - MAX_PKT_CELLS);
  localparam logic [CELL_COUNT_W-1:0] FRAME_CELLS_MAX = CELL_COUNT_W'(MAX_PKT_CELLS);

  logic [CELL_W-1:0] write_cell_q;
  logic [PKT_GEN_W-1:0] write_gen_q;
  logic write_valid_q;
  logic [BANK_W-1:0] last_bank_q;
  logic [BANK_W-1:0] prefer_bank_q;
  logic in_frame_q;
  logic [CELL_COUNT_W-1:0] frame_cells_q;
  pkt_id_t head_id_q;
  logic [CELL_W:0] cells_used_q;

  logic beat_accept;
  logic beat_store;
  logic alloc_needed;
  logic [BANKS-1:0] alloc_candidates;
  logic [BANKS-1:0] alloc_other_banks;
  logic alloc_found;
  logic [BANK_W-1:0] alloc_bank;
  logic alloc_take;
  logic [CELL_W-1:0] alloc_cell;
  pkt_id_t write_id;

  // Beat acceptance
  assign ingress_tready = in_frame_q
      || (admit_enable && write_valid_q && (cells_used_q <= ADMIT_LIMIT));
  assign beat_accept = ingress_tvalid && ingress_tready;
  // Beats past a maximum-size frame are taken from the stream but not
  // stored, so the admission reserve always covers the frame.
  assign beat_store = beat_accept && (frame_cells_q != FRAME_CELLS_MAX);

  // Bank choice
  assign alloc_needed = beat_store || !write_valid_q;
  assign alloc_other_banks = list_writer_valid & ~(BANKS'(1) << last_bank_q);
  assign alloc_candidates = (alloc_other_banks != '0) ? alloc_other_banks : list_writer_valid;

  always_comb begin
    alloc_found = 1'b0;
    alloc_bank  = '0;
    for (int unsigned step = 0; step < BANKS; step++) begin
      if (!alloc_found && alloc_candidates[BANK_W'(prefer_bank_q+BANK_W'(step))]) begin
        alloc_found = 1'b1;
        alloc_bank  = BANK_W'(prefer_bank_q + BANK_W'(step));
      end
    end
  end

  assign alloc_take = alloc_needed && alloc_found;
  assign alloc_cell = {alloc_bank, list_writer_index[alloc_bank]};

  always_comb begin
    writer_list_take = '0;
    writer_list_take[alloc_bank] = alloc_take;
  end

  // Held cell and frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      last_bank_q <= '0;
      prefer_bank_q <= '0;
      in_frame_q <= 1'b0;
      frame_cells_q <= '0;
      cells_used_q <= '0;
    end else begin
      if (alloc_take) begin
        write_valid_q <= 1'b1;
        last_bank_q   <= alloc_bank;
        prefer_bank_q <= alloc_bank + 1'b1;
      end else if (beat_store) begin
        write_valid_q <= 1'b0;
      end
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
      if (alloc_take != walker_writer_freed) begin
        cells_used_q <= alloc_take ? cells_used_q + 1'b1 : cells_used_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      write_cell_q <= alloc_cell;
      write_gen_q  <= list_writer_gen[alloc_bank];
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
