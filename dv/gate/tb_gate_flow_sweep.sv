// Routed table sweep of the flow tracker from unknown register state through reset
module tb_gate_flow_sweep;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic ready;
  logic [31:0] flow_timeout;
  logic [31:0] flow_sweep_interval;
  logic [63:0] time_ns;
  logic seen_valid;
  logic [FLOW_RECORD_W-1:0] seen_record;
  logic cached;
  logic query_valid;
  logic [FLOW_RECORD_W-1:0] writeback_query;
  logic writeback_busy;
  logic probe;
  logic free;
  logic right;
  logic [FLOW_ROW_W-1:0] row;
  logic [2:0] slot;
  logic busy;
  logic probe_done;
  index_entry_t entry;
  logic free_done;
  int errors;

  mgd_flow_sweep dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready              (ready),
      .flow_timeout       (flow_timeout),
      .flow_sweep_interval(flow_sweep_interval),
      .time_ns            (time_ns),
      .seen_valid         (seen_valid),
      .seen_record        (seen_record),
      .cached             (cached),
      .query_valid        (query_valid),
      .writeback_query    (writeback_query),
      .writeback_busy     (writeback_busy),
      .probe              (probe),
      .free               (free),
      .right              (right),
      .row                (row),
      .slot               (slot),
      .busy               (busy),
      .probe_done         (probe_done),
      .entry              (entry),
      .free_done          (free_done)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the probe and free requests and the busy flag
  function automatic logic [3:0] control_outputs();
    return {probe, free, busy, query_valid};
  endfunction

  // The settings and the time are known, as they are in the block. The
  // index has not answered and nothing is cached or being written back.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    ready = 1'b1;
    flow_timeout = 32'd1_000_000;
    flow_sweep_interval = 32'd64;
    time_ns = 64'd0;
    seen_valid = 1'b0;
    seen_record = 'x;
    cached = 1'b0;
    writeback_busy = 1'b0;
    probe_done = 1'b0;
    entry = 'x;
    free_done = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
