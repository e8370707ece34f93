// Routed record pool of the flow index from unknown register state through reset
module tb_gate_flow_pool;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic take;
  logic head_valid_q;
  logic [FLOW_RECORD_W-1:0] head_q;
  logic give_back;
  logic [FLOW_RECORD_W-1:0] give_back_record;
  logic push;
  logic push_room;
  logic [FLOW_RECORD_W-1:0] push_record;
  int errors;

  mgd_flow_pool dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .take            (take),
      .head_valid_q    (head_valid_q),
      .head_q          (head_q),
      .give_back       (give_back),
      .give_back_record(give_back_record),
      .push            (push),
      .push_room       (push_room),
      .push_record     (push_record)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the head's valid and the free list's room
  function automatic logic [1:0] control_outputs();
    return {head_valid_q, push_room};
  endfunction

  // No new flow takes a record and nothing is given back or freed
  initial begin
    errors = 0;
    rst_n = 1'b0;
    take = 1'b0;
    give_back = 1'b0;
    give_back_record = 'x;
    push = 1'b0;
    push_record = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
