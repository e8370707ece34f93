// Routed dispatch policy from unknown register state through reset
module tb_gate_dispatch_policy;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic desc_valid;
  logic desc_ready;
  pkt_desc_t desc;
  logic scan_enable;
  logic fail_closed;
  logic [CLASSES-1:0] class_drop;
  logic [CELL_W:0] overload_threshold;
  logic [CELL_W:0] buffer_cells_used;
  logic image_valid;
  logic tracker_desc_valid;
  logic tracker_desc_ready;
  pkt_desc_t tracker_desc;
  logic tracker_desc_scan;
  logic fate_valid;
  logic [CELL_W-1:0] fate_head;
  fate_t fate;
  logic count_class_valid;
  pkt_class_e count_class;
  logic count_mac_error_valid;
  logic [PORT_W-1:0] count_mac_error_port;
  logic count_overload_drop;
  logic count_no_table_drop;
  logic count_class_drop;
  int errors;

  mgd_dispatch_policy dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .desc_valid           (desc_valid),
      .desc_ready           (desc_ready),
      .desc                 (desc),
      .scan_enable          (scan_enable),
      .fail_closed          (fail_closed),
      .class_drop           (class_drop),
      .overload_threshold   (overload_threshold),
      .buffer_cells_used    (buffer_cells_used),
      .image_valid          (image_valid),
      .tracker_desc_valid   (tracker_desc_valid),
      .tracker_desc_ready   (tracker_desc_ready),
      .tracker_desc         (tracker_desc),
      .tracker_desc_scan    (tracker_desc_scan),
      .fate_valid           (fate_valid),
      .fate_head            (fate_head),
      .fate                 (fate),
      .count_class_valid    (count_class_valid),
      .count_class          (count_class),
      .count_mac_error_valid(count_mac_error_valid),
      .count_mac_error_port (count_mac_error_port),
      .count_overload_drop  (count_overload_drop),
      .count_no_table_drop  (count_no_table_drop),
      .count_class_drop     (count_class_drop)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: handshakes and counter pulses
  function automatic logic [7:0] control_outputs();
    return {
      desc_ready,
      tracker_desc_valid,
      fate_valid,
      count_class_valid,
      count_mac_error_valid,
      count_overload_drop,
      count_no_table_drop,
      count_class_drop
    };
  endfunction

  // Idle inputs are known, and the payload of an idle descriptor is left
  // unknown, so no control output may depend on it
  initial begin
    errors = 0;
    rst_n = 1'b0;
    desc_valid = 1'b0;
    desc = 'x;
    scan_enable = 1'b1;
    fail_closed = 1'b0;
    class_drop = '0;
    overload_threshold = '1;
    buffer_cells_used = '0;
    image_valid = 1'b1;
    tracker_desc_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
