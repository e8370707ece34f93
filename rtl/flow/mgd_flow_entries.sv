// Per-entry state of the context cache that C1 and the side path update by
// entry number: dirty, open miss, in-flight count, flags, generation, last
// packet valid, read error and the aging sweep's use mark. C0 and C1 write
// the entry they take a cycle late, from registers, so no flop here is
// written by an entry number decoded in the cycle of its decision, and the
// readers of these flops forward both late writes.
module mgd_flow_entries
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // C0: an entry taken, allocated or installed
    input  logic                                           take,
    input  logic                                           take_fresh,
    input  logic         [   ENTRY_W-1:0]                  take_entry,
    input  logic                                           allocate,
    input  logic                                           allocate_miss,
    output logic                                           late_valid_q,
    output logic                                           late_fresh_q,
    output logic                                           late_allocate_q,
    output logic                                           late_miss_q,
    output logic         [   ENTRY_W-1:0]                  late_entry_q,
    output logic         [FLOW_GEN_W-1:0]                  late_generation_q,
    // Fills and drained misses
    input  logic                                           take_fill,
    input  logic                                           fill_error,
    input  logic         [   ENTRY_W-1:0]                  fill_entry,
    /* verilator lint_off UNUSEDSIGNAL */  // key, TCP state, range and carry go to the arrays
    input  flow_record_t                                   fill_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           drain_done,
    input  logic         [   ENTRY_W-1:0]                  drain_entry,
    // Aging sweep
    input  logic                                           age_unmark,
    input  logic         [   ENTRY_W-1:0]                  age_entry,
    // C1
    input  logic                                           c1_update,
    input  logic                                           restart,
    input  logic         [   ENTRY_W-1:0]                  c1_entry,
    output logic                                           c1_write_q,
    output logic         [   ENTRY_W-1:0]                  c1_write_entry_q,
    // Side path
    input  logic                                           notice_dec,
    input  logic         [   ENTRY_W-1:0]                  notice_entry,
    input  logic                                           notice_last,
    input  logic         [   ENTRY_W-1:0]                  notice_last_entry,
    input  logic                                           set_drop_flow,
    input  logic                                           set_range,
    input  logic         [   ENTRY_W-1:0]                  set_entry,
    input  logic                                           carry_write,
    input  logic         [   ENTRY_W-1:0]                  carry_write_entry,
    // Completion flags, read a stage early at the range read
    input  logic         [   ENTRY_W-1:0]                  range_read_entry,
    input  logic         [   ENTRY_W-1:0]                  completion_entry,
    output logic                                           completion_drop_flow,
    output logic                                           completion_range_valid,
    output logic         [FLOW_GEN_W-1:0]                  completion_generation,
    // State
    output logic         [   ENTRIES-1:0]                  dirty_q,
    output logic         [   ENTRIES-1:0]                  pending_q,
    output logic         [   ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    output logic         [   ENTRIES-1:0]                  drop_flow_q,
    output logic         [   ENTRIES-1:0]                  range_valid_q,
    output logic         [   ENTRIES-1:0]                  carry_ok_q,
    output logic         [   ENTRIES-1:0][ FLOW_GEN_W-1:0] generation_q,
    output logic         [   ENTRIES-1:0]                  last_valid_q,
    output logic         [   ENTRIES-1:0]                  untrusted_q,
    output logic         [   ENTRIES-1:0]                  used_q,
    output logic         [FLOW_GEN_W-1:0]                  next_generation_q
);

  // Late writes of C0 and C1
  logic c1_write_restart_q;
  logic [FLOW_GEN_W-1:0] c1_write_generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_allocate_q <= 1'b0;
      late_fresh_q <= 1'b0;
      late_miss_q <= 1'b0;
      c1_write_q <= 1'b0;
      c1_write_restart_q <= 1'b0;
    end else begin
      late_valid_q <= take;
      late_allocate_q <= allocate;
      late_fresh_q <= take_fresh;
      late_miss_q <= allocate_miss;
      c1_write_q <= c1_update;
      c1_write_restart_q <= restart;
    end
  end

  always_ff @(posedge clk) begin
    late_entry_q <= take_entry;
    late_generation_q <= next_generation_q;
    c1_write_entry_q <= c1_entry;
    c1_write_generation_q <= next_generation_q;
  end

  // Completion flags. A flag set by the completion ahead in the cycle of the
  // read is forwarded. Nothing else changes the flags or generation of an
  // entry with packets in flight.
  logic completion_drop_flow_q;
  logic completion_range_valid_q;
  logic [FLOW_GEN_W-1:0] completion_generation_q;
  logic set_drop_flow_last_q;
  logic set_range_last_q;
  logic [ENTRY_W-1:0] set_entry_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_drop_flow_last_q <= 1'b0;
      set_range_last_q <= 1'b0;
      completion_drop_flow_q <= 1'b0;
      completion_range_valid_q <= 1'b0;
    end else begin
      set_drop_flow_last_q <= set_drop_flow;
      set_range_last_q <= set_range;
      completion_drop_flow_q <= drop_flow_q[range_read_entry];
      completion_range_valid_q <= range_valid_q[range_read_entry];
    end
  end

  always_ff @(posedge clk) begin
    completion_generation_q <= generation_q[range_read_entry];
    set_entry_last_q <= set_entry;
  end

  assign completion_drop_flow = completion_drop_flow_q ||
      (set_drop_flow_last_q && set_entry_last_q == completion_entry);
  assign completion_range_valid = completion_range_valid_q ||
      (set_range_last_q && set_entry_last_q == completion_entry);
  assign completion_generation = completion_generation_q;

  // Entry flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty_q <= '0;
      pending_q <= '0;
      drop_flow_q <= '0;
      range_valid_q <= '0;
      carry_ok_q <= '0;
      last_valid_q <= '0;
      untrusted_q <= '0;
      used_q <= '0;
      next_generation_q <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        in_flight_q[entry] <= '0;
      end
    end else begin
      // Late writes of C0, then C0 allocation, install and fill
      if (late_valid_q) begin
        last_valid_q[late_entry_q] <= 1'b0;
        used_q[late_entry_q] <= 1'b1;
      end
      if (late_valid_q && late_fresh_q) begin
        drop_flow_q[late_entry_q] <= 1'b0;
        range_valid_q[late_entry_q] <= 1'b0;
        carry_ok_q[late_entry_q] <= 1'b0;
      end
      if (late_allocate_q) begin
        pending_q[late_entry_q] <= late_miss_q;
        dirty_q[late_entry_q]   <= !late_miss_q;
      end
      if (late_valid_q && late_fresh_q) begin
        dirty_q[late_entry_q] <= 1'b1;
      end
      if (take && take_fresh) begin
        next_generation_q <= next_generation_q + 1'b1;
      end
      if (take_fill) begin
        drop_flow_q[fill_entry] <= fill_record.drop_flow && !fill_error;
        range_valid_q[fill_entry] <= fill_record.range_valid && !fill_error;
        carry_ok_q[fill_entry] <= fill_record.carry_ok && !fill_error;
        untrusted_q[fill_entry] <= fill_error;
        dirty_q[fill_entry] <= 1'b0;
      end
      if (drain_done) begin
        pending_q[drain_entry] <= 1'b0;
      end

      // Use marks for the aging sweep
      if (age_unmark) begin
        used_q[age_entry] <= 1'b0;
      end
      if (c1_write_q) begin
        used_q[c1_write_entry_q] <= 1'b1;
      end

      // C1 ownership, a cycle after C1
      if (c1_update && restart) begin
        next_generation_q <= next_generation_q + 1'b1;
      end
      if (c1_write_q) begin
        dirty_q[c1_write_entry_q] <= 1'b1;
        last_valid_q[c1_write_entry_q] <= 1'b1;
        untrusted_q[c1_write_entry_q] <= 1'b0;
        if (c1_write_restart_q) begin
          drop_flow_q[c1_write_entry_q] <= 1'b0;
          range_valid_q[c1_write_entry_q] <= 1'b0;
          carry_ok_q[c1_write_entry_q] <= 1'b0;
        end
        in_flight_q[c1_write_entry_q] <= in_flight_q[c1_write_entry_q] + 1'b1 -
            IN_FLIGHT_W'(notice_dec && notice_entry == c1_write_entry_q);
      end

      // Side updates
      if (notice_dec && !(c1_write_q && notice_entry == c1_write_entry_q)) begin
        in_flight_q[notice_entry] <= in_flight_q[notice_entry] - 1'b1;
      end
      if (notice_last && !(c1_write_q && notice_last_entry == c1_write_entry_q)) begin
        last_valid_q[notice_last_entry] <= 1'b0;
      end
      if (set_drop_flow) begin
        drop_flow_q[set_entry] <= 1'b1;
        dirty_q[set_entry] <= 1'b1;
      end
      if (set_range) begin
        range_valid_q[set_entry] <= 1'b1;
        dirty_q[set_entry] <= 1'b1;
      end
      if (carry_write) begin
        carry_ok_q[carry_write_entry] <= 1'b1;
        dirty_q[carry_write_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_valid_q && late_fresh_q) begin
      generation_q[late_entry_q] <= late_generation_q;
    end
    if (take_fill) begin
      generation_q[fill_entry] <= fill_record.generation;
    end
    if (c1_write_q && c1_write_restart_q) begin
      generation_q[c1_write_entry_q] <= c1_write_generation_q;
    end
  end

endmodule
