// Bound checker of mgd_packet_buffer
module mgd_packet_buffer_chk
  import mgd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ingress_tvalid,
    input logic                 ingress_tready,
    input logic                 ingress_tlast,
    input logic [   SLICES-1:0] read_valid,
    input logic [   SLICES-1:0] read_urgent,
    input logic [   CELL_W-1:0] read_cell             [SLICES],
    input logic [   SLICES-1:0] read_ready,
    input logic [   SLICES-1:0] read_data_valid,
    input logic                 egress_read_valid,
    input logic [   CELL_W-1:0] egress_read_cell,
    input logic                 egress_read_ready,
    input logic                 egress_data_valid,
    input logic                 writer_bank_write_en,
    input logic [   CELL_W-1:0] writer_bank_write_cell,
    input logic [   CELL_W-1:0] writer_bank_write_next,
    input logic [    BANKS-1:0] writer_list_take,
    input logic                 walker_list_push,
    input logic [   CELL_W-1:0] walker_list_cell,
    input logic [BANK_CELL_W:0] list_free_count       [ BANKS],
    input logic [     CELL_W:0] cells_used
);

  // An urgent engine read is served within this many cycles of waiting
  localparam int unsigned URGENT_WAIT_MAX = 11;
  localparam int unsigned WAIT_W = 8;

  // Urgent waits
  logic [WAIT_W-1:0] urgent_wait_q[SLICES];

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic [CELL_W-1:0] slice_cell;
    logic [CELL_W-1:0] slice_cell_q;
    logic slice_stall_q;

    assign slice_cell = read_cell[slice];

    // Request held while not granted
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_stall_q <= 1'b0;
      end else begin
        slice_stall_q <= read_valid[slice] && !read_ready[slice];
      end
    end

    always_ff @(posedge clk) begin
      slice_cell_q <= slice_cell;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        urgent_wait_q[slice] <= '0;
      end else if (read_valid[slice] && read_urgent[slice] && !read_ready[slice]) begin
        if (urgent_wait_q[slice] != '1) urgent_wait_q[slice] <= urgent_wait_q[slice] + 1'b1;
      end else begin
        urgent_wait_q[slice] <= '0;
      end
    end

    a_urgent_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid[slice] && read_urgent[slice] |-> 32'(urgent_wait_q[slice]) <= URGENT_WAIT_MAX);
    a_read_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_stall_q |-> read_valid[slice] && (slice_cell == slice_cell_q));
    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_ready[slice] |-> ##BUFFER_READ_LATENCY read_data_valid[slice]);
    a_read_data_granted :
    assert property (@(posedge clk) disable iff (!rst_n) read_data_valid[slice] |-> $past(
        read_ready[slice], BUFFER_READ_LATENCY
    ));
    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) read_ready[slice] |-> read_valid[slice]);
  end

  a_egress_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_read_valid && !egress_read_ready |=> egress_read_valid && $stable(
      egress_read_cell
  ));
  a_egress_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_read_ready |-> ##BUFFER_READ_LATENCY egress_data_valid);
  a_egress_data_granted :
  assert property (@(posedge clk) disable iff (!rst_n) egress_data_valid |-> $past(
      egress_read_ready, BUFFER_READ_LATENCY
  ));
  a_no_grant_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> read_ready == '0 && !egress_read_ready);

  // One access per bank and cycle
  logic [3:0] bank_accesses[BANKS];

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_accesses[bank] = 4'(writer_bank_write_en
                               && (writer_bank_write_cell[CELL_W-1-:BANK_W] == BANK_W'(bank)));
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        bank_accesses[bank] += 4'(read_ready[slice]
                                  && (read_cell[slice][CELL_W-1-:BANK_W] == BANK_W'(bank)));
      end
      bank_accesses[bank] += 4'(egress_read_ready
                                && (egress_read_cell[CELL_W-1-:BANK_W] == BANK_W'(bank)));
    end
  end

  // Urgent reads first
  logic [BANKS-1:0] bank_urgent_waiting;
  logic [BANKS-1:0] bank_plain_granted;

  always_comb begin
    bank_urgent_waiting = '0;
    bank_plain_granted  = '0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      if (read_valid[slice] && read_urgent[slice] && !read_ready[slice]) begin
        bank_urgent_waiting[read_cell[slice][CELL_W-1-:BANK_W]] = 1'b1;
      end
      if (read_ready[slice] && !read_urgent[slice]) begin
        bank_plain_granted[read_cell[slice][CELL_W-1-:BANK_W]] = 1'b1;
      end
    end
    if (egress_read_ready) begin
      bank_plain_granted[egress_read_cell[CELL_W-1-:BANK_W]] = 1'b1;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) bank_accesses[bank] <= 4'd1);
    a_urgent_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_urgent_waiting[bank] |-> !bank_plain_granted[bank]);
  end

  // Cell ownership: a cell is taken only when free and freed only when taken
  logic [CELLS-1:0] allocated_q;
  logic [CELL_W:0] allocated_count_q;
  logic take;
  logic [CELL_W-1:0] take_cell;
  logic [BANK_W-1:0] take_bank;
  logic [BANK_W-1:0] last_take_bank_q;
  logic last_take_valid_q;
  logic others_empty;

  assign take = (writer_list_take != '0);
  assign take_cell = writer_bank_write_next;
  assign take_bank = take_cell[CELL_W-1-:BANK_W];

  always_comb begin
    others_empty = 1'b1;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (BANK_W'(bank) != take_bank && list_free_count[bank] != '0) others_empty = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      allocated_count_q <= '0;
      last_take_valid_q <= 1'b0;
      last_take_bank_q <= '0;
    end else begin
      if (take) allocated_q[take_cell] <= 1'b1;
      if (walker_list_push) allocated_q[walker_list_cell] <= 1'b0;
      allocated_count_q <= allocated_count_q + (CELL_W + 1)'(take)
          - (CELL_W + 1)'(walker_list_push);
      if (take) begin
        last_take_valid_q <= 1'b1;
        last_take_bank_q  <= take_bank;
      end
    end
  end

  a_take_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(writer_list_take));
  a_take_matches_bank :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> writer_list_take[take_bank]);
  a_take_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !allocated_q[take_cell]);
  a_free_taken_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_list_push |-> allocated_q[walker_list_cell]);
  a_no_take_and_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && walker_list_push |-> take_cell != walker_list_cell);
  a_cells_used :
  assert property (@(posedge clk) disable iff (!rst_n) cells_used == allocated_count_q);
  // A frame starts only with free cells in at least three banks
  localparam int unsigned ADMIT_BANKS = 3;

  logic frame_open_q;
  logic [BANK_W:0] banks_with_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
    end else if (ingress_tvalid && ingress_tready) begin
      frame_open_q <= !ingress_tlast;
    end
  end

  always_comb begin
    banks_with_free = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      banks_with_free += (BANK_W + 1)'(list_free_count[bank] != '0);
    end
  end

  a_frame_start_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_tvalid && ingress_tready && !frame_open_q |-> 32'(banks_with_free) >= ADMIT_BANKS);

  // The banks other than the two fullest have room for a maximum-size frame
  // at its start, so three banks keep free cells until it ends
  int unsigned free_outside_fullest;

  always_comb begin
    int unsigned first;
    int unsigned second;
    first = 0;
    second = 0;
    free_outside_fullest = 0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      free_outside_fullest += 32'(list_free_count[bank]);
      if (32'(list_free_count[bank]) > first) begin
        second = first;
        first  = 32'(list_free_count[bank]);
      end else if (32'(list_free_count[bank]) > second) begin
        second = 32'(list_free_count[bank]);
      end
    end
    free_outside_fullest -= first + second;
  end

  a_frame_start_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_tvalid && ingress_tready && !frame_open_q |-> free_outside_fullest > MAX_PKT_CELLS);
  a_frame_banks_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_open_q |-> 32'(banks_with_free) >= ADMIT_BANKS);

  a_bank_rotates :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && last_take_valid_q |-> take_bank != last_take_bank_q || others_empty);

  // An urgent engine read waits for at most one grant to each other engine,
  // counted in the cycles when the writer leaves its bank free. Grants start
  // one cycle after reset ends.
  localparam int unsigned URGENT_FREE_WAIT_MAX = SLICES - 1;

  logic grants_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grants_on_q <= 1'b0;
    else grants_on_q <= 1'b1;
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_urgent_free
    logic [BANK_W-1:0] bank;
    logic [WAIT_W-1:0] free_wait_q;

    assign bank = read_cell[slice][CELL_W-1-:BANK_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_wait_q <= '0;
      end else if (!(read_valid[slice] && read_urgent[slice] && !read_ready[slice])) begin
        free_wait_q <= '0;
      end else if (grants_on_q && free_wait_q != '1
          && !(writer_bank_write_en && writer_bank_write_cell[CELL_W-1-:BANK_W] == bank)) begin
        free_wait_q <= free_wait_q + 1'b1;
      end
    end

    a_urgent_free_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(free_wait_q) <= URGENT_FREE_WAIT_MAX);
  end

  // Test plan cover points
  c_urgent_read_beside_egress :
  cover property (@(posedge clk) disable iff (!rst_n) |(read_valid & read_urgent) && egress_read_valid);

endmodule

bind mgd_packet_buffer mgd_packet_buffer_chk u_packet_buffer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingress_tvalid(ingress_tvalid),
    .ingress_tready(ingress_tready),
    .ingress_tlast(ingress_tlast),
    .read_valid(read_valid),
    .read_urgent(read_urgent),
    .read_cell(read_cell),
    .read_ready(read_ready),
    .read_data_valid(read_data_valid),
    .egress_read_valid(egress_read_valid),
    .egress_read_cell(egress_read_cell),
    .egress_read_ready(egress_read_ready),
    .egress_data_valid(egress_data_valid),
    .writer_bank_write_en(writer_bank_write_en),
    .writer_bank_write_cell(writer_bank_write_cell),
    .writer_bank_write_next(writer_bank_write_next),
    .writer_list_take(writer_list_take),
    .walker_list_push(walker_list_push),
    .walker_list_cell(walker_list_cell),
    .list_free_count(list_free_count),
    .cells_used(cells_used)
);
