// Routed return slots of the flow tracker from unknown register state through reset
module tb_gate_flow_returns;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  flow_op_t admit_op;
  logic admit;
  logic admit_credit;
  logic [SLOT_W-1:0] admit_slot;
  logic reentry_valid;
  logic reentry_take;
  flow_op_t reentry_op;
  logic [SLOT_W-1:0] i1_slot;
  logic [RETURN_SLOTS-1:0] i1_before;
  logic [RETURN_SLOTS-1:0] slot_freed_q;
  logic head_valid;
  flow_op_t head_op;
  logic [RETURN_SLOTS-1:0] head_before;
  flow_op_t replay_op;
  flow_op_t c1_op_q;
  logic take_replay;
  logic hold_take;
  logic index_hold;
  logic index_hold_wait;
  logic c1_valid_q;
  kind_e c1_kind_q;
  logic c1_mismatch;
  logic c1_finish;
  logic rematch_push;
  flow_op_t rematch_op;
  logic c1_held;
  int errors;

  mgd_flow_returns dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .admit_op       (admit_op),
      .admit          (admit),
      .admit_credit   (admit_credit),
      .admit_slot     (admit_slot),
      .reentry_valid  (reentry_valid),
      .reentry_take   (reentry_take),
      .reentry_op     (reentry_op),
      .i1_slot        (i1_slot),
      .i1_before      (i1_before),
      .slot_freed_q   (slot_freed_q),
      .head_valid     (head_valid),
      .head_op        (head_op),
      .head_before    (head_before),
      .replay_op      (replay_op),
      .c1_op_q        (c1_op_q),
      .take_replay    (take_replay),
      .hold_take      (hold_take),
      .index_hold     (index_hold),
      .index_hold_wait(index_hold_wait),
      .c1_valid_q     (c1_valid_q),
      .c1_kind_q      (c1_kind_q),
      .c1_mismatch    (c1_mismatch),
      .c1_finish      (c1_finish),
      .rematch_push   (rematch_push),
      .rematch_op     (rematch_op),
      .c1_held        (c1_held)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the admission credit, the re-entry strobe, the holds
  // and the freed slots
  function automatic logic [RETURN_SLOTS+4:0] control_outputs();
    return {admit_credit, reentry_valid, index_hold, index_hold_wait, c1_held, slot_freed_q};
  endfunction

  // No lookup is admitted, at the cache's head or in C1, and every op is
  // unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    admit_op = 'x;
    admit = 1'b0;
    reentry_take = 1'b0;
    i1_slot = 'x;
    head_valid = 1'b0;
    head_op = 'x;
    head_before = 'x;
    replay_op = 'x;
    c1_op_q = 'x;
    take_replay = 1'b0;
    hold_take = 1'b0;
    c1_valid_q = 1'b0;
    c1_kind_q = kind_e'('x);
    c1_mismatch = 1'b0;
    c1_finish = 1'b0;
    rematch_push = 1'b0;
    rematch_op = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
