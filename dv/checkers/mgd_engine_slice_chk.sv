// Bound checker of mgd_engine_slice
module mgd_engine_slice_chk
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           job_valid,
    input logic                           job_ready,
    input scan_job_t                      job,
    input logic                           verdict_valid,
    input logic                           verdict_ready,
    input verdict_t                       verdict,
    input logic                           unit_verdict_valid,
    input logic                           verdict_in_ready,
    input logic          [INFLIGHT_W-1:0] inflight_q,
    input logic                           scan_start,
    input logic                           scan_start_allow,
    input logic          [           5:0] epoch_count_0,
    input logic          [           5:0] epoch_count_1,
    input logic                           job_take,
    input logic          [    EPOCHS-1:0] epoch_busy,
    input logic                           carry_valid,
    input logic                           active_epoch,
    input scan_meta_t                     window_meta,
    input scan_context_t                  window_context
);

  // Handshakes
  a_job_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(job_valid));
  a_job_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !$isunknown(job));
  a_verdict_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && !verdict_ready |=> verdict_valid && $stable(
      verdict
  ));
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !job_ready && !verdict_valid && !carry_valid);

  // The verdict unit is never stalled
  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) unit_verdict_valid |-> verdict_in_ready)
  else $error("%m: verdict queue full");
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) job_take == (job_valid && job_ready));
  a_inflight_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight_q) <= VERDICT_QUEUE_DEPTH);
  a_start_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) scan_start |-> scan_start_allow);

  // Epoch use counts
  a_epoch_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 
      32'(epoch_count_0) + 32'(epoch_count_1) <= SLICE_PACKETS);
  a_epoch_leave_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict_ready |-> epoch_busy[verdict.epoch]);

  // Epoch of each packet in the slice, stamped at its take, by head cell
  logic [CELLS-1:0] stamp_q;
  logic [CELL_W-1:0] scan_head_q;
  logic [CELL_W-1:0] window_head;
  logic [5:0] stamped_count_q[EPOCHS];
  logic verdict_pop;

  assign verdict_pop = verdict_valid && verdict_ready;
  assign window_head = window_meta.first ? window_context.packet.id.head : scan_head_q;

  always_ff @(posedge clk) begin
    if (job_take) stamp_q[job.id.head] <= active_epoch;
    if (window_meta.valid) scan_head_q <= window_head;
  end

  for (genvar e = 0; e < EPOCHS; e++) begin : g_stamped
    logic take;
    logic leave;

    assign take  = job_take && (active_epoch == 1'(e));
    assign leave = verdict_pop && (stamp_q[verdict.id.head] == 1'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stamped_count_q[e] <= '0;
      end else begin
        stamped_count_q[e] <= stamped_count_q[e] + 6'(take) - 6'(leave);
      end
    end

    // An epoch that a packet in the slice was stamped with counts as busy
    a_stamped_busy :
    assert property (@(posedge clk) disable iff (!rst_n) stamped_count_q[e] != '0 |-> epoch_busy[e]);
  end

  // Every window, and so every lookup it starts, and the verdict use the stamped epoch
  a_window_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_meta.valid |-> window_meta.epoch == stamp_q[window_head]);
  a_context_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_meta.valid && window_meta.first |-> window_context.packet.epoch == stamp_q[window_head]);
  a_verdict_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_pop |-> verdict.epoch == stamp_q[verdict.id.head]);

  // Test plan cover points
  c_carry_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) verdict_valid && verdict.carry_mismatch);
  c_both_epochs_in_slice :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_count_0 != '0 && epoch_count_1 != '0);

endmodule

bind mgd_engine_slice mgd_engine_slice_chk u_mgd_engine_slice_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_valid         (job_valid),
    .job_ready         (job_ready),
    .job               (job),
    .verdict_valid     (verdict_valid),
    .verdict_ready     (verdict_ready),
    .verdict           (verdict),
    .unit_verdict_valid(unit_verdict_valid),
    .verdict_in_ready  (verdict_in_ready),
    .inflight_q        (u_scan_engine.inflight_q),
    .scan_start        (u_scan_engine.scan_start),
    .scan_start_allow  (u_scan_engine.scan_start_allow),
    .epoch_count_0     (u_scan_engine.epoch_count_q[0]),
    .epoch_count_1     (u_scan_engine.epoch_count_q[1]),
    .job_take          (u_scan_engine.job_take),
    .epoch_busy        (epoch_busy),
    .carry_valid       (carry_valid),
    .active_epoch      (active_epoch),
    .window_meta       (window_meta),
    .window_context    (window_context)
);
