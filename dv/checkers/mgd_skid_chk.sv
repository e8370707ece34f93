// Bound checker of mgd_skid
module mgd_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [1:0] held_q;
  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Entries held, counted from the handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 2'(push) - 2'(pop);
    end
  end

  // Control inputs known
  a_in_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid));
  a_out_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_ready));

  // Producer holds its offer
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !in_ready && !out_valid);

  // Two entries at most, nothing lost
  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) held_q <= 2'd2);
  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) held_q == 2'd2 |-> !in_ready);
  a_valid_matches_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_q != 2'd0));

  // Output held while stalled
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule

bind mgd_skid mgd_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data)
);
