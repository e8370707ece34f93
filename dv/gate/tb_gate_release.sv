// Routed release scheduler from unknown register state through reset
module tb_gate_release;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic sweep_done;
  logic link_valid;
  logic link_ready;
  release_link_t link;
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;
  logic [SLICES-1:0] slice_verdict_valid;
  logic [SLICES-1:0] slice_verdict_ready;
  logic [SLICES*$bits(verdict_t)-1:0] slice_verdict;
  logic egress_job_valid;
  logic egress_job_ready;
  pkt_id_t egress_job_id;
  logic [PKT_LEN_W-1:0] egress_job_len;
  egress_user_t egress_job_user;
  logic drop_valid;
  logic drop_ready;
  pkt_id_t drop_id;
  logic [PKT_LEN_W-1:0] drop_len;
  drop_reason_e drop_reason;
  logic release_notice_valid;
  pkt_id_t release_notice_id;
  logic count_flow_drop_valid;
  logic count_overload_forward;
  logic count_no_table_forward;
  int errors;

  // The slice verdicts are an unpacked array in the RTL and one flat port in
  // the netlist
  mgd_release dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sweep_done            (sweep_done),
      .link_valid            (link_valid),
      .link_ready            (link_ready),
      .link                  (link),
      .direct_valid          (direct_valid),
      .direct_ready          (direct_ready),
      .direct                (direct),
      .slice_verdict_valid   (slice_verdict_valid),
      .slice_verdict_ready   (slice_verdict_ready),
      .slice_verdict         (slice_verdict),
      .egress_job_valid      (egress_job_valid),
      .egress_job_ready      (egress_job_ready),
      .egress_job_id         (egress_job_id),
      .egress_job_len        (egress_job_len),
      .egress_job_user       (egress_job_user),
      .drop_valid            (drop_valid),
      .drop_ready            (drop_ready),
      .drop_id               (drop_id),
      .drop_len              (drop_len),
      .drop_reason           (drop_reason),
      .release_notice_valid  (release_notice_valid),
      .release_notice_id     (release_notice_id),
      .count_flow_drop_valid (count_flow_drop_valid),
      .count_overload_forward(count_overload_forward),
      .count_no_table_forward(count_no_table_forward)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the sweep flag, handshakes and pulses
  function automatic logic [SLICES+8:0] control_outputs();
    return {
      sweep_done,
      link_ready,
      direct_ready,
      slice_verdict_ready,
      egress_job_valid,
      drop_valid,
      release_notice_valid,
      count_flow_drop_valid,
      count_overload_forward,
      count_no_table_forward
    };
  endfunction

  // Idle inputs are known, and every payload is left unknown, so no control
  // output may depend on one
  initial begin
    errors = 0;
    rst_n = 1'b0;
    link_valid = 1'b0;
    link = 'x;
    direct_valid = 1'b0;
    direct = 'x;
    slice_verdict_valid = '0;
    slice_verdict = 'x;
    egress_job_ready = 1'b1;
    drop_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
