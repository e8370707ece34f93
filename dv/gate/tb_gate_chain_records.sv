// Routed packet records of the chain resolver from unknown register state through reset
module tb_gate_chain_records;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_engine_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  scan_meta_t window_meta;
  scan_context_t window_context;
  scan_tail_t window_tail;
  scan_meta_t meta_detect;
  scan_meta_t meta_issue;
  scan_meta_t meta_result;
  scan_meta_t meta_list;
  scan_meta_t meta_event;
  logic [LANES-1:0] start_chunk_valid;
  logic [LANES-1:0][CHUNK_ADDR_W-1:0] start_chunk;
  logic start_forward_detect;
  logic [LANE_W-1:0] start_rotate_detect;
  logic [LANES-1:0] start_state_valid;
  logic [LANES-1:0][STATE_W-1:0] start_state;
  logic start_forward_issue;
  logic [LANE_W-1:0] start_rotate_issue;
  lane_carry_t [LANES-1:0] carry_lanes;
  logic scan_valid;
  logic scan_first;
  logic scan_last;
  scan_packet_t scan_packet;
  logic carry_valid;
  pkt_id_t carry_id;
  job_tag_t carry_tag;
  carry_t carry;
  logic scan_done_pulse;
  logic [15:0] scan_overhead;
  int errors;

  mgd_chain_records dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .window_meta         (window_meta),
      .window_context      (window_context),
      .window_tail         (window_tail),
      .meta_detect         (meta_detect),
      .meta_issue          (meta_issue),
      .meta_result         (meta_result),
      .meta_list           (meta_list),
      .meta_event          (meta_event),
      .start_chunk_valid   (start_chunk_valid),
      .start_chunk         (start_chunk),
      .start_forward_detect(start_forward_detect),
      .start_rotate_detect (start_rotate_detect),
      .start_state_valid   (start_state_valid),
      .start_state         (start_state),
      .start_forward_issue (start_forward_issue),
      .start_rotate_issue  (start_rotate_issue),
      .carry_lanes         (carry_lanes),
      .scan_valid          (scan_valid),
      .scan_first          (scan_first),
      .scan_last           (scan_last),
      .scan_packet         (scan_packet),
      .carry_valid         (carry_valid),
      .carry_id            (carry_id),
      .carry_tag           (carry_tag),
      .carry               (carry),
      .scan_done_pulse     (scan_done_pulse),
      .scan_overhead       (scan_overhead)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the valid flag of every stage's meta, the scan strobes,
  // the carry strobe, the carry's valid flag and the done pulse. The start
  // carries and the forward flags are lane data, read only with a packet's
  // first meta.
  function automatic logic [10:0] control_outputs();
    return {
      meta_detect.valid,
      meta_issue.valid,
      meta_result.valid,
      meta_list.valid,
      meta_event.valid,
      scan_valid,
      scan_first,
      scan_last,
      carry_valid,
      carry.valid,
      scan_done_pulse
    };
  endfunction

  // The window strobes are known and low, and every payload and lane carry
  // is left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    window_meta = 'x;
    window_meta.valid = 1'b0;
    window_meta.first = 1'b0;
    window_meta.last = 1'b0;
    window_meta.keep = 1'b0;
    window_context = 'x;
    window_tail = 'x;
    carry_lanes = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
