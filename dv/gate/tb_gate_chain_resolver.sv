// Routed chain resolver from unknown register state through reset
module tb_gate_chain_resolver;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_engine_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned SEEDS_W = EPOCHS * MAX_LEVELS * SEED_W;

  logic clk;
  logic rst_n;
  scan_meta_t window_meta;
  scan_context_t window_context;
  scan_tail_t window_tail;
  lane_detect_t [LANES-1:0] detect;
  table_write_t table_write;
  logic [SEEDS_W-1:0] pair_seeds;
  logic [SEEDS_W-1:0] output_seeds;
  logic [3*SEEDS_W-1:0] suffix_seeds;
  logic scan_valid;
  logic scan_first;
  logic scan_last;
  scan_packet_t scan_packet;
  lane_event_t [EVENTS_PER_CYCLE-1:0] scan_events;
  logic carry_valid;
  pkt_id_t carry_id;
  job_tag_t carry_tag;
  carry_t carry;
  logic scan_done_pulse;
  logic [15:0] scan_overhead;
  int errors;

  // The seeds are unpacked arrays in the RTL and flat ports in the netlist
  mgd_chain_resolver dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_meta    (window_meta),
      .window_context (window_context),
      .window_tail    (window_tail),
      .detect         (detect),
      .table_write    (table_write),
      .pair_seeds     (pair_seeds),
      .output_seeds   (output_seeds),
      .suffix_seeds   (suffix_seeds),
      .scan_valid     (scan_valid),
      .scan_first     (scan_first),
      .scan_last      (scan_last),
      .scan_packet    (scan_packet),
      .scan_events    (scan_events),
      .carry_valid    (carry_valid),
      .carry_id       (carry_id),
      .carry_tag      (carry_tag),
      .carry          (carry),
      .scan_done_pulse(scan_done_pulse),
      .scan_overhead  (scan_overhead)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the scan strobes, the valid bit of every event, the
  // carry strobe and the done pulse
  function automatic logic [EVENTS_PER_CYCLE+4:0] control_outputs();
    logic [EVENTS_PER_CYCLE-1:0] event_valid;
    for (int unsigned index = 0; index < EVENTS_PER_CYCLE; index++) begin
      event_valid[index] = scan_events[index].valid;
    end
    return {scan_valid, scan_first, scan_last, carry_valid, scan_done_pulse, event_valid};
  endfunction

  // The window strobes, hit flags and table write strobe are known and low,
  // and every payload and seed is left unknown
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
    detect = 'x;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      detect[lane].chunk_hit = 1'b0;
      detect[lane].chunk_start = 1'b0;
      detect[lane].short2_hit = 1'b0;
      detect[lane].short3_hit = 1'b0;
      detect[lane].short1_out.valid = 1'b0;
      detect[lane].short2_out.valid = 1'b0;
      detect[lane].short3_out.valid = 1'b0;
    end
    table_write = 'x;
    table_write.valid = 1'b0;
    pair_seeds = 'x;
    output_seeds = 'x;
    suffix_seeds = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
