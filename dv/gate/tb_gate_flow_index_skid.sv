// Routed skid buffer in front of the flow index from unknown register state through reset
module tb_gate_flow_index_skid;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  // Bits of one lookup (flow_op_t) at the make pnr sizes, as in the layout run
  localparam int unsigned WIDTH = 723;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  int errors;

  mgd_skid dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the two handshakes
  function automatic logic [1:0] control_outputs();
    return {in_ready, out_valid};
  endfunction

  // The lookup is payload and stays unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = 'x;
    out_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
