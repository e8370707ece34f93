// Routed chain lane from unknown register state through reset
module tb_gate_chain_lane;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_engine_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned SEEDS_W = EPOCHS * MAX_LEVELS * SEED_W;

  logic clk;
  logic rst_n;
  scan_meta_t meta_detect;
  lane_detect_t detect;
  logic carry_chunk_valid_detect;
  logic [CHUNK_ADDR_W-1:0] carry_chunk_detect;
  logic carry_forward_detect;
  logic [LANE_W-1:0] carry_rotate_detect;
  scan_meta_t meta_issue;
  logic carry_state_valid_issue;
  logic [STATE_W-1:0] carry_state_issue;
  logic carry_forward_issue;
  logic [LANE_W-1:0] carry_rotate_issue;
  lane_carry_t [LANES-1:0] saved_lanes;
  scan_meta_t meta_result;
  lane_carry_t carry_out;
  lane_carry_t saved_carry;
  scan_meta_t meta_list;
  scan_meta_t meta_event;
  lane_event_t [EVENTS_PER_LANE-1:0] events;
  table_write_t table_write;
  logic [SEEDS_W-1:0] pair_seeds;
  logic [SEEDS_W-1:0] output_seeds;
  logic [3*SEEDS_W-1:0] suffix_seeds;
  int errors;

  // The seeds are unpacked arrays in the RTL and flat ports in the netlist
  mgd_chain_lane dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .meta_detect             (meta_detect),
      .detect                  (detect),
      .carry_chunk_valid_detect(carry_chunk_valid_detect),
      .carry_chunk_detect      (carry_chunk_detect),
      .carry_forward_detect    (carry_forward_detect),
      .carry_rotate_detect     (carry_rotate_detect),
      .meta_issue              (meta_issue),
      .carry_state_valid_issue (carry_state_valid_issue),
      .carry_state_issue       (carry_state_issue),
      .carry_forward_issue     (carry_forward_issue),
      .carry_rotate_issue      (carry_rotate_issue),
      .saved_lanes             (saved_lanes),
      .meta_result             (meta_result),
      .carry_out               (carry_out),
      .saved_carry             (saved_carry),
      .meta_list               (meta_list),
      .meta_event              (meta_event),
      .events                  (events),
      .table_write             (table_write),
      .pair_seeds              (pair_seeds),
      .output_seeds            (output_seeds),
      .suffix_seeds            (suffix_seeds)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the valid flag of every event and the flags of both
  // carries (a state or chunk is held)
  function automatic logic [EVENTS_PER_LANE+3:0] control_outputs();
    logic [EVENTS_PER_LANE-1:0] event_valid;
    for (int unsigned index = 0; index < EVENTS_PER_LANE; index++) begin
      event_valid[index] = events[index].valid;
    end
    return {
      event_valid,
      carry_out.state_valid,
      carry_out.last_chunk_valid,
      saved_carry.state_valid,
      saved_carry.last_chunk_valid
    };
  endfunction

  // An idle stage has its flags low and the rest unknown
  function automatic scan_meta_t idle_meta();
    scan_meta_t meta;
    meta = 'x;
    meta.valid = 1'b0;
    meta.first = 1'b0;
    meta.last = 1'b0;
    meta.keep = 1'b0;
    return meta;
  endfunction

  // Idle inputs and the strobes are known, and every payload and seed is
  // left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    meta_detect = idle_meta();
    meta_issue = idle_meta();
    meta_result = idle_meta();
    meta_list = idle_meta();
    meta_event = idle_meta();
    detect = 'x;
    detect.chunk_hit = 1'b0;
    detect.chunk_start = 1'b0;
    detect.short2_hit = 1'b0;
    detect.short3_hit = 1'b0;
    detect.short1_out.valid = 1'b0;
    detect.short2_out.valid = 1'b0;
    detect.short3_out.valid = 1'b0;
    carry_chunk_valid_detect = 1'b0;
    carry_chunk_detect = 'x;
    carry_state_valid_issue = 1'b0;
    carry_state_issue = 'x;
    carry_forward_detect = 1'b0;
    carry_rotate_detect = 'x;
    carry_forward_issue = 1'b0;
    carry_rotate_issue = 'x;
    saved_lanes = 'x;
    table_write = 'x;
    table_write.valid = 1'b0;
    pair_seeds = 'x;
    output_seeds = 'x;
    suffix_seeds = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
