// Routed parking lists of the flow cache from unknown register state through reset
module tb_gate_flow_park;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic park_append;
  logic [MISS_W-1:0] park_append_miss;
  parked_t park_write_data;
  logic park_free;
  logic dram_fill_valid;
  logic dram_fill_error;
  logic [MISS_W-1:0] dram_fill_miss;
  logic [ENTRY_W-1:0] dram_fill_entry;
  flow_record_t dram_fill_record;
  logic dram_fill_take;
  logic fill_valid;
  logic fill_error;
  logic [ENTRY_W-1:0] fill_entry;
  flow_record_t fill_record;
  parked_t fill_first;
  logic take_fill;
  logic take_replay;
  logic replay_valid_q;
  logic replay_loading_q;
  parked_t replay_q;
  logic drain_done;
  logic [MISS_W-1:0] drain_miss;
  logic [ENTRY_W-1:0] drain_entry;
  int errors;

  mgd_flow_park dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .park_append     (park_append),
      .park_append_miss(park_append_miss),
      .park_write_data (park_write_data),
      .park_free       (park_free),
      .dram_fill_valid (dram_fill_valid),
      .dram_fill_error (dram_fill_error),
      .dram_fill_miss  (dram_fill_miss),
      .dram_fill_entry (dram_fill_entry),
      .dram_fill_record(dram_fill_record),
      .dram_fill_take  (dram_fill_take),
      .fill_valid      (fill_valid),
      .fill_error      (fill_error),
      .fill_entry      (fill_entry),
      .fill_record     (fill_record),
      .fill_first      (fill_first),
      .take_fill       (take_fill),
      .take_replay     (take_replay),
      .replay_valid_q  (replay_valid_q),
      .replay_loading_q(replay_loading_q),
      .replay_q        (replay_q),
      .drain_done      (drain_done),
      .drain_miss      (drain_miss),
      .drain_entry     (drain_entry)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: free space, the fill and replay lanes and the drain strobe
  function automatic logic [5:0] control_outputs();
    return {park_free, dram_fill_take, fill_valid, replay_valid_q, replay_loading_q, drain_done};
  endfunction

  // No lookup is parked, no fill arrives and every payload is unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    park_append = 1'b0;
    park_append_miss = 'x;
    park_write_data = 'x;
    dram_fill_valid = 1'b0;
    dram_fill_error = 1'bx;
    dram_fill_miss = 'x;
    dram_fill_entry = 'x;
    dram_fill_record = 'x;
    take_fill = 1'b0;
    take_replay = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
