// Routed completion unit from unknown register state through reset
module tb_gate_completion;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned VERDICTS_W = SLICES * $bits(verdict_t);

  logic clk;
  logic rst_n;
  logic [SLICES-1:0] slice_verdict_valid;
  logic [SLICES-1:0] slice_verdict_ready;
  logic [VERDICTS_W-1:0] slice_verdict;
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;
  logic completion_valid;
  logic completion_ready;
  flow_completion_t completion;
  logic result_valid;
  flow_result_t result;
  logic [SLICES-1:0] release_slice_valid;
  logic [SLICES-1:0] release_slice_ready;
  logic [VERDICTS_W-1:0] release_slice;
  logic release_direct_valid;
  logic release_direct_ready;
  release_verdict_t release_direct;
  logic count_verdict_valid;
  logic [$bits(action_e)-1:0] count_verdict_action;
  logic count_group_valid;
  logic [STAT_GROUP_W-1:0] count_group;
  int errors;

  // The verdicts of the slices are unpacked arrays in the RTL and flat
  // ports in the netlist
  mgd_completion dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_verdict_valid (slice_verdict_valid),
      .slice_verdict_ready (slice_verdict_ready),
      .slice_verdict       (slice_verdict),
      .direct_valid        (direct_valid),
      .direct_ready        (direct_ready),
      .direct              (direct),
      .completion_valid    (completion_valid),
      .completion_ready    (completion_ready),
      .completion          (completion),
      .result_valid        (result_valid),
      .result              (result),
      .release_slice_valid (release_slice_valid),
      .release_slice_ready (release_slice_ready),
      .release_slice       (release_slice),
      .release_direct_valid(release_direct_valid),
      .release_direct_ready(release_direct_ready),
      .release_direct      (release_direct),
      .count_verdict_valid (count_verdict_valid),
      .count_verdict_action(count_verdict_action),
      .count_group_valid   (count_group_valid),
      .count_group         (count_group)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the handshakes on every side and the two counter
  // pulses. The completion, the verdicts to release, the counted action and
  // the statistics group are read only with their valids.
  function automatic logic [2*SLICES+4:0] control_outputs();
    return {
      slice_verdict_ready,
      direct_ready,
      completion_valid,
      release_slice_valid,
      release_direct_valid,
      count_verdict_valid,
      count_group_valid
    };
  endfunction

  // Idle inputs are known, and every verdict and flow result is left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    slice_verdict_valid = '0;
    slice_verdict = 'x;
    direct_valid = 1'b0;
    direct = 'x;
    completion_ready = 1'b1;
    result_valid = 1'b0;
    result = 'x;
    release_slice_ready = '1;
    release_direct_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
