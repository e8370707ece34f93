// Parking of the context cache: lookups that wait for a miss sit in a RAM,
// linked per miss in arrival order. Filled misses enter a drain queue, and
// the list at its head replays into C0 one op at a time. A miss closes only
// when its list is empty and no replay of it is on its way.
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
    // Filled misses
    input  logic                  take_fill,
    input  logic    [ MISS_W-1:0] fill_miss,
    input  logic    [ENTRY_W-1:0] fill_entry,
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

  always_comb begin
    park_free = 1'b0;
    park_free_slot = '0;
    for (int slot = PARK_SLOTS - 1; slot >= 0; slot--) begin
      if (!park_used_q[slot]) begin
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

  assign drain_miss = drain_miss_q[drain_head_q];
  assign replay_fetch = (drain_count_q != 0) && list_busy_q[drain_miss] &&
      !replay_loading_q && (!replay_valid_q || take_replay);
  assign park_write = park_append;
  assign park_write_slot = park_free_slot;
  assign park_read = replay_fetch;
  assign park_read_slot = list_head_q[drain_miss];
  assign drain_done = (drain_count_q != 0) && !list_busy_q[drain_miss] &&
      (replay_out_q == 0) && !(park_append && park_append_miss == drain_miss);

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
  logic list_pop;

  assign list_pop = replay_fetch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_used_q   <= '0;
      list_busy_q   <= '0;
      drain_count_q <= '0;
      drain_head_q  <= '0;
      drain_tail_q  <= '0;
    end else begin
      if (list_pop) begin
        park_used_q[list_head_q[drain_miss]] <= 1'b0;
      end
      if (park_append) begin
        park_used_q[park_free_slot] <= 1'b1;
      end
      if (list_pop && !(park_append && park_append_miss == drain_miss) &&
          list_head_q[drain_miss] == list_tail_q[drain_miss]) begin
        list_busy_q[drain_miss] <= 1'b0;
      end
      if (park_append) begin
        list_busy_q[park_append_miss] <= 1'b1;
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
      list_head_q[drain_miss] <= park_next_q[list_head_q[drain_miss]];
    end
    if (park_append) begin
      if (!list_busy_q[park_append_miss] ||
          (list_pop && drain_miss == park_append_miss &&
           list_head_q[drain_miss] == list_tail_q[drain_miss])) begin
        list_head_q[park_append_miss] <= park_free_slot;
      end else begin
        park_next_q[list_tail_q[park_append_miss]] <= park_free_slot;
      end
      list_tail_q[park_append_miss] <= park_free_slot;
    end
    if (take_fill) begin
      drain_miss_q[drain_tail_q]  <= fill_miss;
      drain_entry_q[drain_tail_q] <= fill_entry;
    end
  end

  assign drain_entry = drain_entry_q[drain_head_q];

endmodule
