// Routed descriptor queue in front of the flow tracker, from unknown register state through reset
module tb_gate_flow_queue;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic desc_valid;
  logic desc_ready;
  pkt_desc_t desc;
  logic desc_scan;
  logic tracker_desc_valid;
  logic tracker_desc_ready;
  pkt_desc_t tracker_desc;
  logic tracker_desc_scan;
  int errors;

  mgd_flow_queue dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc              (desc),
      .desc_scan         (desc_scan),
      .tracker_desc_valid(tracker_desc_valid),
      .tracker_desc_ready(tracker_desc_ready),
      .tracker_desc      (tracker_desc),
      .tracker_desc_scan (tracker_desc_scan)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the two handshakes
  function automatic logic [1:0] control_outputs();
    return {desc_ready, tracker_desc_valid};
  endfunction

  // The descriptor and its scan flag are payload and stay unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    desc_valid = 1'b0;
    desc = 'x;
    desc_scan = 1'bx;
    tracker_desc_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
