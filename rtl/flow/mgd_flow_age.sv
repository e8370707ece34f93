// Aging sweep of the context cache: one entry every AGE_STEP_CYCLES, taken
// only in a cycle with no lookup, fill, replay or side read, so it uses spare
// array ports. An idle entry used since the last pass is only marked unused,
// and an idle unused one is written back if dirty and freed.
module mgd_flow_age
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    ready,
    // Lanes that keep the array ports busy
    input  logic                                    in_valid,
    input  logic                                    fill_valid,
    input  logic                                    replay_valid,
    input  logic                                    replay_loading,
    input  logic                                    side_carry_read,
    input  logic                                    side_range_read,
    input  logic                                    writeback_free,
    // The entry's row and state
    input  tag_row_t                                age_row,
    input  logic     [ENTRIES-1:0]                  dirty_q,
    input  logic     [ENTRIES-1:0]                  pending_q,
    input  logic     [ENTRIES-1:0]                  used_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only zero is told apart
    input  logic     [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    /* verilator lint_on UNUSEDSIGNAL */
    // Entries C0 and C1 hold this cycle, and their late writes
    input  logic                                    c1_valid,
    input  logic     [ENTRY_W-1:0]                  c1_entry,
    input  logic                                    late_valid,
    input  logic     [ENTRY_W-1:0]                  late_entry,
    input  logic                                    c1_write,
    input  logic     [ENTRY_W-1:0]                  c1_write_entry,
    // Step
    output logic     [ENTRY_W-1:0]                  age_entry_q,
    output logic                                    age_unmark,
    output logic                                    age_free,
    output logic                                    age_writeback
);

  // The row is read at the entry in every cycle, and the timer keeps the
  // sweep from stepping again before the row of a new entry is out. The
  // conditions come from registers, to keep the sweep off the lookup
  // decision.
  logic [$clog2(AGE_STEP_CYCLES)-1:0] age_timer_q;
  logic age_slot;
  logic age_idle;
  logic age_step;

  assign age_slot = age_timer_q == 0 && ready && !in_valid && !fill_valid && !replay_valid &&
      !replay_loading && !side_carry_read && !side_range_read;
  assign age_idle = age_row[age_entry_q[1:0]].valid && !pending_q[age_entry_q] &&
      in_flight_q[age_entry_q] == 0 && !(c1_valid && c1_entry == age_entry_q) &&
      !(late_valid && late_entry == age_entry_q) && !(c1_write && c1_write_entry == age_entry_q);
  assign age_step = age_slot && !(age_idle && !used_q[age_entry_q] && dirty_q[age_entry_q] &&
      !writeback_free);
  assign age_unmark = age_step && age_idle;
  assign age_free = age_step && age_idle && !used_q[age_entry_q];
  assign age_writeback = age_free && dirty_q[age_entry_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_entry_q <= '0;
      age_timer_q <= '1;
    end else if (age_step) begin
      age_entry_q <= age_entry_q + 1'b1;
      age_timer_q <= '1;
    end else if (age_timer_q != 0) begin
      age_timer_q <= age_timer_q - 1'b1;
    end
  end

endmodule
