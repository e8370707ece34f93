// Routed output queue of the flow tracker from unknown register state through reset
module tb_gate_flow_out_queue;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  // Bits of one flow descriptor (flow_desc_t) at the make pnr sizes, as in
  // the layout run
  localparam int unsigned WIDTH = 530;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [2:0] count;
  int errors;

  mgd_fifo dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the two handshakes and the fill count
  function automatic logic [4:0] control_outputs();
    return {in_ready, out_valid, count};
  endfunction

  // The descriptor is payload and stays unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = 'x;
    out_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
