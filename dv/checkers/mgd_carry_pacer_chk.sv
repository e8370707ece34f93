// Bound checker of mgd_carry_pacer
module mgd_carry_pacer_chk
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid
);

  // The slice's jobs bound its carry writes, so the queue never overflows
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);

  // Writes leave SLICES + 1 cycles apart
  for (genvar gap = 1; gap <= SLICES; gap++) begin : g_gap
    a_spaced :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ##gap !out_valid);
  end

endmodule

bind mgd_carry_pacer mgd_carry_pacer_chk u_carry_pacer_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid)
);
