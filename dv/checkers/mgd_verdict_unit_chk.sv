// Bound checker of mgd_verdict_unit
module mgd_verdict_unit_chk
  import mgd_pkg::*;
#(
    parameter int unsigned VERDICT_LATENCY = 9
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         scan_valid,
    input logic                         scan_first,
    input logic                         scan_last,
    input logic                         verdict_valid,
    input verdict_t                     verdict,
    input logic                         verdict_unrecorded_valid,
    input logic     [EVENT_COUNT_W-1:0] verdict_unrecorded
);

  logic in_packet_q;
  logic [VERDICT_LATENCY-1:0] history_q;

  // Input history, cleared with the unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[VERDICT_LATENCY-2:0], scan_valid && scan_last};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (scan_valid) begin
      in_packet_q <= !scan_last;
    end
  end

  // Controls known
  a_scan_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(scan_valid));
  a_scan_framing_known :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> !$isunknown(
      {scan_first, scan_last}
  ));
  a_verdict_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {verdict_valid, verdict_unrecorded_valid}
  ));

  // Packet framing
  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid && scan_first |-> !in_packet_q);
  a_inside_packet :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid && !scan_first |-> in_packet_q);

  // Fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid == history_q[VERDICT_LATENCY-1]);

  // Verdict consistency
  a_recorded_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> 32'(verdict.recorded) ==
          ((verdict.qualifying > EVENT_COUNT_W'(RECORD_EVENTS)) ?
              RECORD_EVENTS : 32'(verdict.qualifying)));
  a_qualifying_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict.qualifying <= verdict.occurrences);
  a_matched :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict.matched == (verdict.qualifying != '0));
  a_pass_unmatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && !verdict.matched |-> verdict.action == ACTION_PASS);
  a_unrecorded_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_unrecorded_valid |-> verdict_valid
          && verdict_unrecorded == verdict.qualifying - EVENT_COUNT_W'(verdict.recorded)
          && verdict_unrecorded != '0);
  a_unrecorded_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.qualifying > EVENT_COUNT_W'(RECORD_EVENTS)
      |-> verdict_unrecorded_valid);

  // Test plan cover points
  c_events_past_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_unrecorded_valid && verdict_unrecorded != '0);
  c_drop_flow_verdict :
  cover property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && verdict.action == ACTION_DROP_FLOW);

endmodule

bind mgd_verdict_unit mgd_verdict_unit_chk #(
    .VERDICT_LATENCY(VERDICT_LATENCY)
) u_verdict_unit_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .scan_valid              (scan_valid),
    .scan_first              (scan_first),
    .scan_last               (scan_last),
    .verdict_valid           (verdict_valid),
    .verdict                 (verdict),
    .verdict_unrecorded_valid(verdict_unrecorded_valid),
    .verdict_unrecorded      (verdict_unrecorded)
);
