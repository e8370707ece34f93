// Routed parser from unknown register state through reset
module tb_gate_parser;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic ingress_beat_valid;
  logic [DATA_W-1:0] ingress_data;
  logic [BEAT_BYTES-1:0] ingress_keep;
  logic ingress_last;
  ingress_user_t ingress_user;
  pkt_id_t ingress_id;
  logic [63:0] time_ns;
  logic desc_valid;
  logic desc_ready;
  pkt_desc_t desc;
  logic parser_ready;
  int errors;

  mgd_parser dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ingress_beat_valid(ingress_beat_valid),
      .ingress_data      (ingress_data),
      .ingress_keep      (ingress_keep),
      .ingress_last      (ingress_last),
      .ingress_user      (ingress_user),
      .ingress_id        (ingress_id),
      .time_ns           (time_ns),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc              (desc),
      .parser_ready      (parser_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the descriptor strobe and the frame credit, which the
  // ingress side acts on. The descriptor is read only with its valid.
  function automatic logic [1:0] control_outputs();
    return {desc_valid, parser_ready};
  endfunction

  // The beat strobe is low and the ready high, and every beat field, the
  // packet ID and the time are left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    ingress_beat_valid = 1'b0;
    ingress_data = 'x;
    ingress_keep = 'x;
    ingress_last = 'x;
    ingress_user = 'x;
    ingress_id = 'x;
    time_ns = 'x;
    desc_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
