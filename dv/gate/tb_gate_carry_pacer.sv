// Routed carry write pacer from unknown register state through reset
module tb_gate_carry_pacer;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic in_valid;
  pkt_id_t in_id;
  job_tag_t in_tag;
  carry_t in_carry;
  logic out_valid;
  pkt_id_t out_id;
  job_tag_t out_tag;
  carry_t out_carry;
  int errors;

  mgd_carry_pacer dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_id    (in_id),
      .in_tag   (in_tag),
      .in_carry (in_carry),
      .out_valid(out_valid),
      .out_id   (out_id),
      .out_tag  (out_tag),
      .out_carry(out_carry)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control output: the write strobe
  function automatic logic control_outputs();
    return out_valid;
  endfunction

  // The write itself is payload and stays unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_id = 'x;
    in_tag = 'x;
    in_carry = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
