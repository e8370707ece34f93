// Bound checker of mgd_reset_sync
module mgd_reset_sync_chk #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic sync_rst_n
);

  logic [7:0] high_cycles_q;

  // Clock edges since the input reset was released, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_cycles_q <= '0;
    end else if (high_cycles_q != 8'hff) begin
      high_cycles_q <= high_cycles_q + 8'd1;
    end
  end

  a_input_known :
  assert property (@(posedge clk) !$isunknown(rst_n));
  a_held_in_reset :
  assert property (@(posedge clk) !rst_n |=> !sync_rst_n);
  a_release_after_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_rst_n == (32'(high_cycles_q) >= STAGES));

endmodule

bind mgd_reset_sync mgd_reset_sync_chk #(
    .STAGES(STAGES)
) u_reset_sync_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sync_rst_n(sync_rst_n)
);
