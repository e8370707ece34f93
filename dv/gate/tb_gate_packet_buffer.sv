// Routed packet buffer from unknown register state through reset
module tb_gate_packet_buffer;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic ingress_tvalid;
  logic ingress_tready;
  logic [DATA_W-1:0] ingress_tdata;
  logic [BEAT_BYTES-1:0] ingress_tkeep;
  logic ingress_tlast;
  ingress_user_t ingress_tuser;
  logic admit_enable;
  logic ingress_beat_valid;
  pkt_id_t ingress_id;
  logic [CELL_W:0] cells_used;
  logic [SLICES-1:0] read_valid;
  logic [SLICES-1:0] read_urgent;
  logic [SLICES*CELL_W-1:0] read_cell;
  logic [SLICES-1:0] read_ready;
  logic [SLICES-1:0] read_data_valid;
  logic [SLICES*DATA_W-1:0] read_data;
  logic [SLICES*CELL_W-1:0] read_data_next;
  logic egress_read_valid;
  logic [CELL_W-1:0] egress_read_cell;
  logic egress_read_ready;
  logic egress_data_valid;
  logic [DATA_W-1:0] egress_data;
  logic [CELL_W-1:0] egress_data_next;
  logic egress_link_valid;
  logic [CELL_W-1:0] egress_link_cell;
  logic [CELL_W-1:0] egress_link_next;
  logic egress_free_valid;
  logic egress_free_ready;
  logic [CELL_W-1:0] egress_free_head;
  logic drop_free_valid;
  logic drop_free_ready;
  logic [CELL_W-1:0] drop_free_head;
  int errors;

  // The read ports of the slices are unpacked arrays in the RTL and flat
  // ports in the netlist
  mgd_packet_buffer dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ingress_tvalid    (ingress_tvalid),
      .ingress_tready    (ingress_tready),
      .ingress_tdata     (ingress_tdata),
      .ingress_tkeep     (ingress_tkeep),
      .ingress_tlast     (ingress_tlast),
      .ingress_tuser     (ingress_tuser),
      .admit_enable      (admit_enable),
      .ingress_beat_valid(ingress_beat_valid),
      .ingress_id        (ingress_id),
      .cells_used        (cells_used),
      .read_valid        (read_valid),
      .read_urgent       (read_urgent),
      .read_cell         (read_cell),
      .read_ready        (read_ready),
      .read_data_valid   (read_data_valid),
      .read_data         (read_data),
      .read_data_next    (read_data_next),
      .egress_read_valid (egress_read_valid),
      .egress_read_cell  (egress_read_cell),
      .egress_read_ready (egress_read_ready),
      .egress_data_valid (egress_data_valid),
      .egress_data       (egress_data),
      .egress_data_next  (egress_data_next),
      .egress_link_valid (egress_link_valid),
      .egress_link_cell  (egress_link_cell),
      .egress_link_next  (egress_link_next),
      .egress_free_valid (egress_free_valid),
      .egress_free_ready (egress_free_ready),
      .egress_free_head  (egress_free_head),
      .drop_free_valid   (drop_free_valid),
      .drop_free_ready   (drop_free_ready),
      .drop_free_head    (drop_free_head)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: handshakes, the beat strobe and the cell count, which
  // admission and the overload policy act on
  function automatic logic [3*SLICES+CELL_W+6:0] control_outputs();
    return {
      ingress_tready,
      ingress_beat_valid,
      cells_used,
      read_ready,
      read_data_valid,
      egress_read_ready,
      egress_data_valid,
      egress_free_ready,
      drop_free_ready
    };
  endfunction

  // Idle inputs are known, and every payload is left unknown, so no control
  // output may depend on one
  initial begin
    errors = 0;
    rst_n = 1'b0;
    ingress_tvalid = 1'b0;
    ingress_tdata = 'x;
    ingress_tkeep = 'x;
    ingress_tlast = 'x;
    ingress_tuser = 'x;
    admit_enable = 1'b1;
    read_valid = '0;
    read_urgent = 'x;
    read_cell = 'x;
    egress_read_valid = 1'b0;
    egress_read_cell = 'x;
    egress_link_valid = 1'b0;
    egress_link_cell = 'x;
    egress_free_valid = 1'b0;
    egress_free_head = 'x;
    drop_free_valid = 1'b0;
    drop_free_head = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
