// Parking of the context cache: lookups that wait for a miss sit in a RAM,
// linked per miss in arrival order. A fill is taken from the DRAM side
// together with the first lookup of its list, read from the RAM on the way,
// and waits for C0 in a queue of two. Once C0 has taken the fill its miss
// enters a drain queue, and the rest of its list replays into C0 one op at
// a time. A miss closes only when its list is empty and no replay of it is
// on its way.
module mgd_flow_park
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // C0 appends a lookup to the list of a miss
    input  logic                  park_append,
    input  logic    [ MISS_W-1:0] park_append_miss,
    input  parked_t               park_write_data,
    output logic                  park_free,
    // Fills from the DRAM side
    input  logic                  dram_fill_valid,
    input  logic                  dram_fill_error,
    input  logic    [ MISS_W-1:0] dram_fill_miss,
    input  logic    [ENTRY_W-1:0] dram_fill_entry,
    input  flow_record_t          dram_fill_record,
    output logic                  dram_fill_take,
    // Fills with their first lookup, for C0
    output logic                  fill_valid,
    output logic                  fill_error,
    output logic    [ENTRY_W-1:0] fill_entry,
    output flow_record_t          fill_record,
    output parked_t               fill_first,
    input  logic                  take_fill,
    // Replays
    input  logic                  take_replay,
    output logic                  replay_valid_q,
    output logic                  replay_loading_q,
    output parked_t               replay_q,
    // Miss closed
    output logic                  drain_done,
    output logic    [ MISS_W-1:0] drain_miss,
    output logic    [ENTRY_W-1:0] drain_entry
);

  localparam int unsigned PARKED_W = $bits(parked_t);

  logic park_write;
  logic [PARK_W-1:0] park_write_slot;
  logic park_read;
  logic [PARK_W-1:0] park_read_slot;
  logic [PARKED_W-1:0] park_read_raw;

  mgd_ram_1r1w #(
      .DEPTH(PARK_SLOTS),
      .WIDTH(PARKED_W)
  ) u_park (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (park_read),
      .read_addr (park_read_slot),
      .read_data (park_read_raw),
      .write_en  (park_write),
      .write_addr(park_write_slot),
      .write_data(park_write_data)
  );

  logic [PARK_SLOTS-1:0] park_used_q;
  logic [PARK_W-1:0] park_next_q[PARK_SLOTS];
  logic [PARK_W-1:0] list_head_q[FLOW_MISSES];
  logic [PARK_W-1:0] list_tail_q[FLOW_MISSES];
  logic [FLOW_MISSES-1:0] list_busy_q;
  logic [PARK_W-1:0] park_free_slot;
  logic list_pop;
  logic [MISS_W-1:0] pop_miss;

  // Links of a lookup are made a cycle after C0 parks it, from registers,
  // because C0's decision comes too late in the cycle for the list pointers.
  // Its slot counts as taken from the cycle it is written.
  logic link_valid_q;
  logic [MISS_W-1:0] link_miss_q;
  logic [PARK_W-1:0] link_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= park_append;
    end
  end

  always_ff @(posedge clk) begin
    if (park_append) begin
      link_miss_q <= park_append_miss;
      link_slot_q <= park_free_slot;
    end
  end

  always_comb begin
    park_free = 1'b0;
    park_free_slot = '0;
    for (int slot = PARK_SLOTS - 1; slot >= 0; slot--) begin
      if (!park_used_q[slot] && !(link_valid_q && link_slot_q == PARK_W'(slot))) begin
        park_free = 1'b1;
        park_free_slot = PARK_W'(slot);
      end
    end
  end


  // Drain queue: filled misses whose lists replay in order
  logic [MISS_W-1:0] drain_miss_q[FLOW_MISSES];
  logic [ENTRY_W-1:0] drain_entry_q[FLOW_MISSES];
  logic [MISS_W:0] drain_count_q;
  logic [MISS_W-1:0] drain_head_q;
  logic [MISS_W-1:0] drain_tail_q;
  logic [1:0] replay_out_q;
  logic replay_fetch;

  logic [MISS_W-1:0] drain_head_miss_q;
  logic [ENTRY_W-1:0] drain_head_entry_q;

  assign drain_miss = drain_head_miss_q;
  assign replay_fetch = (drain_count_q != 0) && list_busy_q[drain_miss] &&
      !replay_loading_q && (!replay_valid_q || take_replay);

  // A pop takes the list of the drain head or of the fill, and the head,
  // tail and next link of both lists are read beside each other, so the
  // pop's choice only picks between them
  logic [PARK_W-1:0] drain_list_head;
  logic [PARK_W-1:0] drain_list_next;
  logic drain_list_last;
  logic [PARK_W-1:0] fill_list_head;
  logic [PARK_W-1:0] fill_list_next;
  logic fill_list_last;
  logic [PARK_W-1:0] pop_head;
  logic [PARK_W-1:0] pop_next;
  logic pop_last;

  assign drain_list_head = list_head_q[drain_miss];
  assign drain_list_next = park_next_q[drain_list_head];
  assign drain_list_last = drain_list_head == list_tail_q[drain_miss];
  assign fill_list_head = list_head_q[dram_fill_miss];
  assign fill_list_next = park_next_q[fill_list_head];
  assign fill_list_last = fill_list_head == list_tail_q[dram_fill_miss];
  assign pop_head = replay_fetch ? drain_list_head : fill_list_head;
  assign pop_next = replay_fetch ? drain_list_next : fill_list_next;
  assign pop_last = replay_fetch ? drain_list_last : fill_list_last;

  assign park_write = park_append;
  assign park_write_slot = park_free_slot;
  assign park_read = list_pop;
  assign park_read_slot = pop_head;

  // Fill queue. A fill is taken from the DRAM side only when the queue will
  // have room for it in the cycle its first lookup comes out of the RAM,
  // counted without this cycle's take to keep C0 off the DRAM handshake.
  localparam int unsigned FILL_QUEUE = 2;

  logic fill_fetch;
  logic fill_load_q;
  logic fill_load_error_q;
  logic [MISS_W-1:0] fill_load_miss_q;
  logic [ENTRY_W-1:0] fill_load_entry_q;
  flow_record_t fill_load_record_q;
  logic [1:0] fill_count_q;
  logic fill_head_q;
  logic fill_tail_q;
  logic [FILL_QUEUE-1:0] fill_error_q;
  logic [FILL_QUEUE-1:0][MISS_W-1:0] fill_miss_q;
  logic [FILL_QUEUE-1:0][ENTRY_W-1:0] fill_entry_q;
  flow_record_t fill_record_q[FILL_QUEUE];
  parked_t fill_first_q[FILL_QUEUE];
  logic [MISS_W-1:0] fill_miss;

  assign fill_fetch = dram_fill_valid && !replay_fetch &&
      (2'(fill_count_q) + 2'(fill_load_q) < 2'(FILL_QUEUE));
  assign dram_fill_take = fill_fetch;
  assign list_pop = replay_fetch || fill_fetch;
  assign pop_miss = replay_fetch ? drain_miss : dram_fill_miss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_load_q  <= 1'b0;
      fill_count_q <= '0;
      fill_head_q  <= 1'b0;
      fill_tail_q  <= 1'b0;
      fill_load_error_q <= 1'b0;
      fill_error_q <= '0;
    end else begin
      fill_load_q  <= fill_fetch;
      if (fill_fetch) begin
        fill_load_error_q <= dram_fill_error;
      end
      if (fill_load_q) begin
        fill_error_q[fill_tail_q] <= fill_load_error_q;
      end
      fill_count_q <= fill_count_q + 2'(fill_load_q) - 2'(take_fill);
      if (fill_load_q) begin
        fill_tail_q <= !fill_tail_q;
      end
      if (take_fill) begin
        fill_head_q <= !fill_head_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_fetch) begin
      fill_load_miss_q   <= dram_fill_miss;
      fill_load_entry_q  <= dram_fill_entry;
      fill_load_record_q <= dram_fill_record;
    end
    if (fill_load_q) begin
      fill_miss_q[fill_tail_q] <= fill_load_miss_q;
      fill_entry_q[fill_tail_q] <= fill_load_entry_q;
      fill_record_q[fill_tail_q] <= fill_load_record_q;
      fill_first_q[fill_tail_q] <= parked_t'(park_read_raw);
    end
  end

  assign fill_valid  = fill_count_q != 0;
  assign fill_error  = fill_error_q[fill_head_q];
  assign fill_miss   = fill_miss_q[fill_head_q];
  assign fill_entry  = fill_entry_q[fill_head_q];
  assign fill_record = fill_record_q[fill_head_q];
  assign fill_first  = fill_first_q[fill_head_q];
  assign drain_done = (drain_count_q != 0) && !list_busy_q[drain_miss] &&
      (replay_out_q == 0) && !(park_append && park_append_miss == drain_miss) &&
      !(link_valid_q && link_miss_q == drain_miss);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_loading_q <= 1'b0;
      replay_valid_q <= 1'b0;
      replay_out_q <= '0;
    end else begin
      replay_loading_q <= replay_fetch;
      if (replay_loading_q) begin
        replay_valid_q <= 1'b1;
      end else if (take_replay) begin
        replay_valid_q <= 1'b0;
      end
      replay_out_q <= replay_out_q + 2'(replay_fetch) - 2'(take_replay);
    end
  end

  always_ff @(posedge clk) begin
    if (replay_loading_q) begin
      replay_q <= parked_t'(park_read_raw);
    end
  end

  // Lists and drain queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_used_q   <= '0;
      list_busy_q   <= '0;
      drain_count_q <= '0;
      drain_head_q  <= '0;
      drain_tail_q  <= '0;
    end else begin
      if (list_pop) begin
        park_used_q[pop_head] <= 1'b0;
      end
      if (link_valid_q) begin
        park_used_q[link_slot_q] <= 1'b1;
      end
      if (list_pop && !(link_valid_q && link_miss_q == pop_miss) && pop_last) begin
        list_busy_q[pop_miss] <= 1'b0;
      end
      if (link_valid_q) begin
        list_busy_q[link_miss_q] <= 1'b1;
      end
      drain_count_q <= drain_count_q + (MISS_W + 1)'(take_fill) - (MISS_W + 1)'(drain_done);
      if (take_fill) begin
        drain_tail_q <= drain_tail_q + 1'b1;
      end
      if (drain_done) begin
        drain_head_q <= drain_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_pop) begin
      list_head_q[pop_miss] <= pop_next;
    end
    if (link_valid_q) begin
      if (!list_busy_q[link_miss_q] || (list_pop && pop_miss == link_miss_q && pop_last)) begin
        list_head_q[link_miss_q] <= link_slot_q;
      end
      // The old tail's link is written even when a pop takes that tail in
      // the same cycle, so this write waits on no pop. The link of a slot
      // that leaves is never read.
      if (list_busy_q[link_miss_q]) begin
        park_next_q[list_tail_q[link_miss_q]] <= link_slot_q;
      end
      list_tail_q[link_miss_q] <= link_slot_q;
    end
    if (take_fill) begin
      drain_miss_q[drain_tail_q]  <= fill_miss;
      drain_entry_q[drain_tail_q] <= fill_entry;
    end
  end

  // The drain head is kept in registers, loaded from the slot behind it or
  // from a fill that enters a queue about to run empty
  logic [MISS_W-1:0] drain_after_head;

  assign drain_after_head = drain_head_q + 1'b1;

  always_ff @(posedge clk) begin
    if (drain_done ? drain_count_q == 1 : drain_count_q == 0) begin
      drain_head_miss_q  <= fill_miss;
      drain_head_entry_q <= fill_entry;
    end else if (drain_done) begin
      drain_head_miss_q  <= drain_miss_q[drain_after_head];
      drain_head_entry_q <= drain_entry_q[drain_after_head];
    end
  end

  assign drain_entry = drain_head_entry_q;

endmodule
