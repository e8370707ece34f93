// Routed hash stage of the flow tracker from unknown register state through reset
module tb_gate_flow_hash;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic [3*32-1:0] flow_seed;
  logic in_valid;
  logic in_ready;
  pkt_desc_t in_desc;
  logic in_scan;
  logic out_valid;
  logic out_ready;
  flow_op_t out_op;
  int errors;

  // The seeds are an unpacked array in the RTL and one flat port in the
  // netlist
  mgd_flow_hash dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flow_seed(flow_seed),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_desc  (in_desc),
      .in_scan  (in_scan),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_op   (out_op)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the two handshakes
  function automatic logic [1:0] control_outputs();
    return {in_ready, out_valid};
  endfunction

  // The seeds are known settings, and the descriptor is unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    flow_seed = {32'h9e37_79b9, 32'h85eb_ca6b, 32'hc2b2_ae35};
    in_valid = 1'b0;
    in_desc = 'x;
    in_scan = 1'bx;
    out_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
