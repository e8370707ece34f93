// Routed flow index from unknown register state through reset
module tb_gate_flow_index;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic ready;
  logic in_valid;
  logic in_ready;
  flow_op_t in_op;
  logic out_valid;
  flow_op_t out_op;
  index_result_t out_result;
  logic [RETURN_SLOTS-1:0] out_before;
  logic out_take;
  logic [SLOT_W-1:0] i1_slot;
  logic [RETURN_SLOTS-1:0] i1_before;
  logic [RETURN_SLOTS-1:0] slot_freed;
  logic give_back;
  logic [FLOW_RECORD_W-1:0] give_back_record;
  logic next_valid;
  logic [FLOW_SET_W-1:0] next_set;
  logic queued_valid;
  logic [FLOW_SET_W-1:0] queued_set;
  logic [3:0] displace_slot;
  index_write_t write;
  logic [FLOW_STASH-1:0] stash_used;
  logic sweep_probe;
  logic sweep_free;
  logic sweep_right;
  logic [FLOW_ROW_W-1:0] sweep_row;
  logic [2:0] sweep_slot;
  logic sweep_busy;
  logic sweep_probe_done;
  index_entry_t sweep_entry;
  logic sweep_free_done;
  logic sweep_freed;
  int errors;

  mgd_flow_index dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ready           (ready),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_op           (in_op),
      .out_valid       (out_valid),
      .out_op          (out_op),
      .out_result      (out_result),
      .out_before      (out_before),
      .out_take        (out_take),
      .i1_slot         (i1_slot),
      .i1_before       (i1_before),
      .slot_freed      (slot_freed),
      .give_back       (give_back),
      .give_back_record(give_back_record),
      .next_valid      (next_valid),
      .next_set        (next_set),
      .queued_valid    (queued_valid),
      .queued_set      (queued_set),
      .displace_slot   (displace_slot),
      .write           (write),
      .stash_used      (stash_used),
      .sweep_probe     (sweep_probe),
      .sweep_free      (sweep_free),
      .sweep_right     (sweep_right),
      .sweep_row       (sweep_row),
      .sweep_slot      (sweep_slot),
      .sweep_busy      (sweep_busy),
      .sweep_probe_done(sweep_probe_done),
      .sweep_entry     (sweep_entry),
      .sweep_free_done (sweep_free_done),
      .sweep_freed     (sweep_freed)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the row clear flag, the handshakes, the valids of the
  // next set and of the op queued behind the head, the stash flags and the
  // sweep strobes
  function automatic logic [FLOW_STASH+7:0] control_outputs();
    return {
      ready,
      in_ready,
      out_valid,
      next_valid,
      queued_valid,
      stash_used,
      sweep_probe_done,
      sweep_free_done,
      sweep_freed
    };
  endfunction

  // No op, write, give-back or sweep request is offered. The slot masks of
  // the return slots come from reset registers there and are known.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_op = 'x;
    out_take = 1'b0;
    i1_before = '0;
    slot_freed = '0;
    give_back = 1'b0;
    give_back_record = 'x;
    displace_slot = 'x;
    write = 'x;
    write.row_valid = 1'b0;
    write.stash_valid = 1'b0;
    sweep_probe = 1'b0;
    sweep_free = 1'b0;
    sweep_right = 1'bx;
    sweep_row = 'x;
    sweep_slot = 'x;
    sweep_busy = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
