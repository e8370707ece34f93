// Reset synchronizer: asynchronous assertion, synchronous deassertion
module mgd_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  if (STAGES < 2) begin : g_stages_check
    $error("mgd_reset_sync needs at least two stages");
  end

  // The last stage is kept apart so that it only ever drives resets
  logic [STAGES-2:0] stage_q;
  logic sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      sync_q  <= 1'b0;
    end else begin
      stage_q <= (STAGES - 1)'({stage_q, 1'b1});
      sync_q  <= stage_q[STAGES-2];
    end
  end

  assign sync_rst_n = sync_q;

endmodule
