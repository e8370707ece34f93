// Routed dispatcher from unknown register state through reset
module tb_gate_dispatcher;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic sweep_done;
  logic flow_desc_valid;
  logic flow_desc_ready;
  flow_desc_t flow_desc;
  logic fate_valid;
  logic [CELL_W-1:0] fate_head;
  fate_t fate;
  logic [SLICES-1:0] job_valid;
  logic [SLICES-1:0] job_ready;
  scan_job_t job;
  logic [SLICES-1:0] job_credit;
  logic [SLICES-1:0] slice_finish_ok;
  logic [SLICES-1:0] slice_done;
  logic carry_read_valid;
  logic carry_read_ready;
  flow_handle_t carry_read_flow;
  pkt_id_t carry_read_id;
  logic carry_resp_valid;
  pkt_id_t carry_resp_id;
  carry_t carry_resp;
  logic carry_ack_valid;
  job_tag_t carry_ack_tag;
  logic link_valid;
  logic link_ready;
  release_link_t link;
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;
  int errors;

  mgd_dispatcher dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .flow_desc_valid (flow_desc_valid),
      .flow_desc_ready (flow_desc_ready),
      .flow_desc       (flow_desc),
      .fate_valid      (fate_valid),
      .fate_head       (fate_head),
      .fate            (fate),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .job_credit      (job_credit),
      .slice_finish_ok (slice_finish_ok),
      .slice_done      (slice_done),
      .carry_read_valid(carry_read_valid),
      .carry_read_ready(carry_read_ready),
      .carry_read_flow (carry_read_flow),
      .carry_read_id   (carry_read_id),
      .carry_resp_valid(carry_resp_valid),
      .carry_resp_id   (carry_resp_id),
      .carry_resp      (carry_resp),
      .carry_ack_valid (carry_ack_valid),
      .carry_ack_tag   (carry_ack_tag),
      .link_valid      (link_valid),
      .link_ready      (link_ready),
      .link            (link),
      .direct_valid    (direct_valid),
      .direct_ready    (direct_ready),
      .direct          (direct)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the sweep flag, handshakes and the finish permits
  function automatic logic [2*SLICES+4:0] control_outputs();
    return {
      sweep_done,
      flow_desc_ready,
      job_valid,
      slice_finish_ok,
      carry_read_valid,
      link_valid,
      direct_valid
    };
  endfunction

  // Idle inputs are known and every payload is left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    flow_desc_valid = 1'b0;
    flow_desc = 'x;
    fate_valid = 1'b0;
    fate_head = 'x;
    fate = 'x;
    job_ready = '1;
    job_credit = '0;
    slice_done = '0;
    carry_read_ready = 1'b1;
    carry_resp_valid = 1'b0;
    carry_resp_id = 'x;
    carry_resp = 'x;
    carry_ack_valid = 1'b0;
    carry_ack_tag = 'x;
    link_ready = 1'b1;
    direct_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
