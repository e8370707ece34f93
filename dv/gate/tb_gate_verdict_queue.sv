// Routed verdict queue of the engine slice from unknown register state through reset
module tb_gate_verdict_queue;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned DEPTH = 32;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  verdict_t in_data;
  logic out_valid;
  logic out_ready;
  verdict_t out_data;
  logic [COUNT_W-1:0] count;
  int errors;

  mgd_engine_queue dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the two handshakes and the count, which the slice's
  // checker reads
  function automatic logic [COUNT_W+1:0] control_outputs();
    return {in_ready, out_valid, count};
  endfunction

  // The verdict is payload and stays unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = 'x;
    out_ready = 1'b1;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
