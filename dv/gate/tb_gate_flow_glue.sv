// Routed glue of the flow tracker from unknown register state through reset
module tb_gate_flow_glue;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic hash_valid;
  flow_op_t hash_op;
  logic admit_credit;
  logic [SLOT_W-1:0] admit_slot;
  logic reentry_valid;
  flow_op_t reentry_op;
  logic skid_in_ready;
  logic skid_in_valid;
  flow_op_t skid_in_op;
  flow_op_t admit_op;
  logic admit;
  logic reentry_take;
  logic [COUNTERS-1:0] cache_count;
  logic [COUNTERS-1:0] side_count;
  logic write_error;
  logic sweep_freed;
  logic fill_take;
  logic fill_stale;
  logic [COUNTERS-1:0] count_pulse;
  int errors;

  mgd_flow_glue dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .hash_valid   (hash_valid),
      .hash_op      (hash_op),
      .admit_credit (admit_credit),
      .admit_slot   (admit_slot),
      .reentry_valid(reentry_valid),
      .reentry_op   (reentry_op),
      .skid_in_ready(skid_in_ready),
      .skid_in_valid(skid_in_valid),
      .skid_in_op   (skid_in_op),
      .admit_op     (admit_op),
      .admit        (admit),
      .reentry_take (reentry_take),
      .cache_count  (cache_count),
      .side_count   (side_count),
      .write_error  (write_error),
      .sweep_freed  (sweep_freed),
      .fill_take    (fill_take),
      .fill_stale   (fill_stale),
      .count_pulse  (count_pulse)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the skid's valid, the takes and the counter pulses
  function automatic logic [COUNTERS+2:0] control_outputs();
    return {skid_in_valid, admit, reentry_take, count_pulse};
  endfunction

  // No lookup is offered, the skid has room and no unit counts an event
  initial begin
    errors = 0;
    rst_n = 1'b0;
    hash_valid = 1'b0;
    hash_op = 'x;
    admit_credit = 1'b1;
    admit_slot = 'x;
    reentry_valid = 1'b0;
    reentry_op = 'x;
    skid_in_ready = 1'b1;
    cache_count = '0;
    side_count = '0;
    write_error = 1'b0;
    sweep_freed = 1'b0;
    fill_take = 1'b0;
    fill_stale = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
