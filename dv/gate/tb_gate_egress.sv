// Routed egress from unknown register state through reset
module tb_gate_egress;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic egress_job_valid;
  logic egress_job_ready;
  pkt_id_t egress_job_id;
  logic [PKT_LEN_W-1:0] egress_job_len;
  egress_user_t egress_job_user;
  logic egress_link_valid;
  logic [CELL_W-1:0] egress_link_cell;
  logic [CELL_W-1:0] egress_link_next;
  logic egress_read_valid;
  logic [CELL_W-1:0] egress_read_cell;
  logic egress_read_ready;
  logic egress_data_valid;
  logic [DATA_W-1:0] egress_data;
  logic egress_free_valid;
  logic egress_free_ready;
  logic [CELL_W-1:0] egress_free_head;
  logic egress_tvalid;
  logic egress_tready;
  logic [DATA_W-1:0] egress_tdata;
  logic [BEAT_BYTES-1:0] egress_tkeep;
  logic egress_tlast;
  egress_user_t egress_tuser;
  logic count_sent_valid;
  logic [PORT_W-1:0] count_sent_port;
  int errors;

  mgd_egress dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .egress_job_valid (egress_job_valid),
      .egress_job_ready (egress_job_ready),
      .egress_job_id    (egress_job_id),
      .egress_job_len   (egress_job_len),
      .egress_job_user  (egress_job_user),
      .egress_link_valid(egress_link_valid),
      .egress_link_cell (egress_link_cell),
      .egress_link_next (egress_link_next),
      .egress_read_valid(egress_read_valid),
      .egress_read_cell (egress_read_cell),
      .egress_read_ready(egress_read_ready),
      .egress_data_valid(egress_data_valid),
      .egress_data      (egress_data),
      .egress_free_valid(egress_free_valid),
      .egress_free_ready(egress_free_ready),
      .egress_free_head (egress_free_head),
      .egress_tvalid    (egress_tvalid),
      .egress_tready    (egress_tready),
      .egress_tdata     (egress_tdata),
      .egress_tkeep     (egress_tkeep),
      .egress_tlast     (egress_tlast),
      .egress_tuser     (egress_tuser),
      .count_sent_valid (count_sent_valid),
      .count_sent_port  (count_sent_port)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: handshakes, the end of frame and the counter pulse
  function automatic logic [6:0] control_outputs();
    return {
      egress_job_ready,
      egress_link_valid,
      egress_read_valid,
      egress_free_valid,
      egress_tvalid,
      egress_tlast,
      count_sent_valid
    };
  endfunction

  // Idle inputs are known, and every payload is left unknown, so no control
  // output may depend on one
  initial begin
    errors = 0;
    rst_n = 1'b0;
    egress_job_valid = 1'b0;
    egress_job_id = 'x;
    egress_job_len = 'x;
    egress_job_user = 'x;
    egress_link_next = 'x;
    egress_read_ready = 1'b1;
    egress_data_valid = 1'b0;
    egress_data = 'x;
    egress_free_ready = 1'b1;
    egress_tready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
