// Routed verdict unit from unknown register state through reset
module tb_gate_verdict_unit;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic scan_valid;
  logic scan_first;
  logic scan_last;
  scan_packet_t scan_packet;
  lane_event_t [EVENTS_PER_CYCLE-1:0] scan_events;
  logic [EPOCHS*PORT_RANGES*$bits(port_range_t)-1:0] port_ranges;
  logic verdict_valid;
  verdict_t verdict;
  logic verdict_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] verdict_unrecorded;
  int errors;

  // The port ranges are an unpacked array in the RTL and one flat port in
  // the netlist
  mgd_verdict_unit dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .scan_valid              (scan_valid),
      .scan_first              (scan_first),
      .scan_last               (scan_last),
      .scan_packet             (scan_packet),
      .scan_events             (scan_events),
      .port_ranges             (port_ranges),
      .verdict_valid           (verdict_valid),
      .verdict                 (verdict),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded      (verdict_unrecorded)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the verdict strobe and the unrecorded-event pulse
  function automatic logic [1:0] control_outputs();
    return {verdict_valid, verdict_unrecorded_valid};
  endfunction

  // The scan strobes and the valid bit of every event are known and low,
  // and every payload and the port ranges are left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    scan_valid = 1'b0;
    scan_first = 1'b0;
    scan_last = 1'b0;
    scan_packet = 'x;
    scan_events = 'x;
    for (int unsigned index = 0; index < EVENTS_PER_CYCLE; index++) begin
      scan_events[index].valid = 1'b0;
    end
    port_ranges = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
