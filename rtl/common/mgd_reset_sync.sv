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

  logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = stage_q[STAGES-1];

endmodule
