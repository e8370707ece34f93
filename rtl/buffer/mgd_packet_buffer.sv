// Packet buffer: 512 KB of 64-byte cells in eight single-port banks
//
// The writer stores one ingress beat per cycle in a cell it took ahead from a
// bank free list, together with the pointer to the packet's next cell. The
// engines and egress read cells through per-bank arbiters, one access per
// bank and cycle, and get the data and next pointer BUFFER_READ_LATENCY cycles
// after the grant. Freed packets are walked back into the free lists through
// private copies of the next pointers, and egress walks its packets through
// another copy, so neither uses a bank slot.
module mgd_packet_buffer
  import mgd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // ingress stream
    input  logic                           ingress_tvalid,
    output logic                           ingress_tready,
    input  logic          [    DATA_W-1:0] ingress_tdata,
    /* verilator lint_off UNUSEDSIGNAL */  // the parser takes keep and user, a cell holds data only
    input  logic          [BEAT_BYTES-1:0] ingress_tkeep,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           ingress_tlast,
    /* verilator lint_off UNUSEDSIGNAL */  // the parser takes keep and user, a cell holds data only
    input  ingress_user_t                  ingress_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           admit_enable,
    output logic                           ingress_beat_valid,
    output pkt_id_t                        ingress_id,
    output logic          [      CELL_W:0] cells_used,
    // engine read ports
    input  logic          [    SLICES-1:0] read_valid,
    input  logic          [    SLICES-1:0] read_urgent,
    input  logic          [    CELL_W-1:0] read_cell         [SLICES],
    output logic          [    SLICES-1:0] read_ready,
    output logic          [    SLICES-1:0] read_data_valid,
    output logic          [    DATA_W-1:0] read_data         [SLICES],
    output logic          [    CELL_W-1:0] read_data_next    [SLICES],
    // egress read port and chain lookup
    input  logic                           egress_read_valid,
    input  logic          [    CELL_W-1:0] egress_read_cell,
    output logic                           egress_read_ready,
    output logic                           egress_data_valid,
    output logic          [    DATA_W-1:0] egress_data,
    output logic          [    CELL_W-1:0] egress_data_next,
    input  logic                           egress_link_valid,
    input  logic          [    CELL_W-1:0] egress_link_cell,
    output logic          [    CELL_W-1:0] egress_link_next,
    // packet frees by head cell
    input  logic                           egress_free_valid,
    output logic                           egress_free_ready,
    input  logic          [    CELL_W-1:0] egress_free_head,
    input  logic                           drop_free_valid,
    output logic                           drop_free_ready,
    input  logic          [    CELL_W-1:0] drop_free_head
);

  localparam int unsigned READERS = SLICES + 1;
  localparam int unsigned READER_W = $clog2(READERS);
  localparam int unsigned EGRESS_READER = SLICES;
  localparam int unsigned CELL_COUNT_W = $clog2(MAX_PKT_CELLS + 1);
  localparam int unsigned WORD_W = DATA_W + CELL_W;
  localparam int unsigned URGENT_COUNT_W = $clog2(SLICES + 1);
  localparam int unsigned LATE_LEVELS = 3;
  localparam int unsigned WAIT_W = 4;

  typedef struct packed {
    logic [CELL_W-1:0] next;
    logic [DATA_W-1:0] data;
  } cell_word_t;

  // Free lists
  logic [BANKS-1:0] list_writer_kept;
  logic [BANKS-1:0] list_writer_spare;
  logic [BANK_CELL_W-1:0] list_writer_index[BANKS];
  logic [PKT_GEN_W-1:0] list_writer_gen[BANKS];
  logic [BANK_CELL_W:0] list_free_count[BANKS];
  logic [BANKS-1:0] list_writer_free;
  logic [BANKS-1:0] writer_list_take;
  logic walker_list_push;
  logic [CELL_W-1:0] walker_list_cell;

  // Writer
  logic writer_bank_write_en;
  logic [CELL_W-1:0] writer_bank_write_cell;
  logic [CELL_W-1:0] writer_bank_write_next;
  logic writer_count_write_en;
  logic [CELL_W-1:0] writer_count_write_head;
  logic [CELL_COUNT_W-1:0] writer_count_write_cells;
  logic [BANKS-1:0] writer_arbiter_hold;
  logic [URGENT_COUNT_W-1:0] reader_writer_urgent[BANKS];
  logic [BANKS-1:0] reader_writer_late_q[LATE_LEVELS];
  logic [WAIT_W-1:0] urgent_wait_q[SLICES];

  // Readers
  logic [READERS-1:0] reader_arbiter_valid;
  logic [READERS-1:0] reader_arbiter_urgent;
  logic [CELL_W-1:0] reader_cell[READERS];
  logic [BANK_W-1:0] reader_arbiter_bank[READERS];
  logic [READERS-1:0] arbiter_reader_grant;
  logic [BANKS-1:0] arbiter_bank_read;
  logic [READER_W-1:0] arbiter_bank_reader[BANKS];

  // Banks
  logic bank_en[BANKS];
  logic bank_we[BANKS];
  logic [BANK_CELL_W-1:0] bank_addr[BANKS];
  cell_word_t bank_wdata;
  cell_word_t bank_rdata[BANKS];

  // Read return
  logic [READERS-1:0] return_valid_s1;
  logic [BANK_W-1:0] return_bank_s1[READERS];
  logic [READERS-1:0] return_valid_s2;
  cell_word_t return_word_s2[READERS];

  // Free lists, one per bank
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_list
    mgd_buffer_free_list u_free_list (
        .clk(clk),
        .rst_n(rst_n),
        .walker_list_push(walker_list_push && (walker_list_cell[CELL_W-1-:BANK_W] == BANK_W'(bank))),
        .walker_list_index(walker_list_cell[BANK_CELL_W-1:0]),
        .list_writer_kept(list_writer_kept[bank]),
        .list_writer_spare(list_writer_spare[bank]),
        .writer_list_take(writer_list_take[bank]),
        .list_writer_index(list_writer_index[bank]),
        .list_writer_gen(list_writer_gen[bank]),
        .list_free_count(list_free_count[bank])
    );
  end

  // Banks with free cells anywhere in their list, counting this cycle's free
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      list_writer_free[bank] = (list_free_count[bank] != '0) || (walker_list_push
          && (walker_list_cell[CELL_W-1-:BANK_W] == BANK_W'(bank)));
    end
  end

  // Urgent engine reads per bank
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      reader_writer_urgent[bank] = '0;
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        reader_writer_urgent[bank] += URGENT_COUNT_W'(read_valid[slice] && read_urgent[slice]
            && (read_cell[slice][CELL_W-1-:BANK_W] == BANK_W'(bank)));
      end
    end
  end

  // Cycles each urgent engine read has waited, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slice = 0; slice < SLICES; slice++) urgent_wait_q[slice] <= '0;
    end else begin
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        if (!(read_valid[slice] && read_urgent[slice]) || read_ready[slice]) begin
          urgent_wait_q[slice] <= '0;
        end else if (urgent_wait_q[slice] != '1) begin
          urgent_wait_q[slice] <= urgent_wait_q[slice] + 1'b1;
        end
      end
    end
  end

  // Banks with an urgent read that has waited 2, 4 or 8 cycles and more
  // A read that is not granted keeps its request, so the banks are known a
  // cycle ahead and reach the writer's choice from flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_writer_late_q <= '{default: '0};
    end else begin
      for (int unsigned level = 0; level < LATE_LEVELS; level++) begin
        reader_writer_late_q[level] <= '0;
        for (int unsigned slice = 0; slice < SLICES; slice++) begin
          if (read_valid[slice] && read_urgent[slice] && !read_ready[slice]
              && (32'(urgent_wait_q[slice]) + 1 >= (2 << level))) begin
            reader_writer_late_q[level][read_cell[slice][CELL_W-1-:BANK_W]] <= 1'b1;
          end
        end
      end
    end
  end

  // Writer
  mgd_buffer_writer u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_tvalid(ingress_tvalid),
      .ingress_tready(ingress_tready),
      .ingress_tlast(ingress_tlast),
      .admit_enable(admit_enable),
      .list_writer_kept(list_writer_kept),
      .list_writer_spare(list_writer_spare),
      .list_writer_index(list_writer_index),
      .list_writer_gen(list_writer_gen),
      .list_writer_free(list_writer_free),
      .list_free_count(list_free_count),
      .writer_list_take(writer_list_take),
      .walker_writer_freed(walker_list_push),
      .reader_writer_urgent(reader_writer_urgent),
      .reader_writer_late(reader_writer_late_q),
      .writer_bank_write_en(writer_bank_write_en),
      .writer_bank_write_cell(writer_bank_write_cell),
      .writer_bank_write_next(writer_bank_write_next),
      .writer_count_write_en(writer_count_write_en),
      .writer_count_write_head(writer_count_write_head),
      .writer_count_write_cells(writer_count_write_cells),
      .ingress_beat_valid(ingress_beat_valid),
      .ingress_id(ingress_id),
      .cells_used(cells_used)
  );

  always_comb begin
    writer_arbiter_hold = '0;
    writer_arbiter_hold[writer_bank_write_cell[CELL_W-1-:BANK_W]] = writer_bank_write_en;
  end

  // Read arbitration
  always_comb begin
    for (int unsigned reader = 0; reader < SLICES; reader++) begin
      reader_arbiter_valid[reader] = read_valid[reader];
      reader_arbiter_urgent[reader] = read_urgent[reader];
      reader_cell[reader] = read_cell[reader];
    end
    reader_arbiter_valid[EGRESS_READER] = egress_read_valid;
    reader_arbiter_urgent[EGRESS_READER] = 1'b0;
    reader_cell[EGRESS_READER] = egress_read_cell;
    for (int unsigned reader = 0; reader < READERS; reader++) begin
      reader_arbiter_bank[reader] = reader_cell[reader][CELL_W-1-:BANK_W];
    end
  end

  mgd_buffer_read_arbiter #(
      .READERS(READERS)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .reader_arbiter_valid(reader_arbiter_valid),
      .reader_arbiter_urgent(reader_arbiter_urgent),
      .reader_arbiter_bank(reader_arbiter_bank),
      .writer_arbiter_hold(writer_arbiter_hold),
      .arbiter_reader_grant(arbiter_reader_grant),
      .arbiter_bank_read(arbiter_bank_read),
      .arbiter_bank_reader(arbiter_bank_reader)
  );

  assign read_ready = arbiter_reader_grant[SLICES-1:0];
  assign egress_read_ready = arbiter_reader_grant[EGRESS_READER];

  // Banks
  assign bank_wdata.next = writer_bank_write_next;
  assign bank_wdata.data = ingress_tdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_we[bank] = writer_arbiter_hold[bank];
    assign bank_en[bank] = writer_arbiter_hold[bank] || arbiter_bank_read[bank];
    always_comb begin
      bank_addr[bank] = writer_bank_write_cell[BANK_CELL_W-1:0];
      if (!writer_arbiter_hold[bank]) begin
        for (int unsigned reader = 0; reader < READERS; reader++) begin
          if (arbiter_bank_reader[bank] == READER_W'(reader)) begin
            bank_addr[bank] = reader_cell[reader][BANK_CELL_W-1:0];
          end
        end
      end
    end

    mgd_ram_sp #(
        .DEPTH(BANK_CELLS),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .en(bank_en[bank]),
        .we(bank_we[bank]),
        .addr(bank_addr[bank]),
        .wdata(bank_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  // Read return, registered after the bank output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_s1 <= '0;
      return_valid_s2 <= '0;
    end else begin
      return_valid_s1 <= arbiter_reader_grant;
      return_valid_s2 <= return_valid_s1;
    end
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_return
    always_ff @(posedge clk) begin
      if (arbiter_reader_grant[reader]) begin
        return_bank_s1[reader] <= reader_arbiter_bank[reader];
      end
      if (return_valid_s1[reader]) begin
        return_word_s2[reader] <= bank_rdata[return_bank_s1[reader]];
      end
    end
  end

  always_comb begin
    for (int unsigned reader = 0; reader < SLICES; reader++) begin
      read_data[reader] = return_word_s2[reader].data;
      read_data_next[reader] = return_word_s2[reader].next;
    end
  end

  assign read_data_valid = return_valid_s2[SLICES-1:0];
  assign egress_data_valid = return_valid_s2[EGRESS_READER];
  assign egress_data = return_word_s2[EGRESS_READER].data;
  assign egress_data_next = return_word_s2[EGRESS_READER].next;

  // Egress copy of the next pointers
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH(CELL_W)
  ) u_egress_link_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(egress_link_valid),
      .read_addr(egress_link_cell),
      .read_data(egress_link_next),
      .write_en(writer_bank_write_en),
      .write_addr(writer_bank_write_cell),
      .write_data(writer_bank_write_next)
  );

  // Packet frees
  mgd_buffer_free_walker u_free_walker (
      .clk(clk),
      .rst_n(rst_n),
      .egress_walker_valid(egress_free_valid),
      .egress_walker_ready(egress_free_ready),
      .egress_walker_head(egress_free_head),
      .drop_walker_valid(drop_free_valid),
      .drop_walker_ready(drop_free_ready),
      .drop_walker_head(drop_free_head),
      .writer_walker_link_en(writer_bank_write_en),
      .writer_walker_link_cell(writer_bank_write_cell),
      .writer_walker_link_next(writer_bank_write_next),
      .writer_walker_count_en(writer_count_write_en),
      .writer_walker_count_head(writer_count_write_head),
      .writer_walker_count_cells(writer_count_write_cells),
      .walker_list_push(walker_list_push),
      .walker_list_cell(walker_list_cell)
  );

endmodule
