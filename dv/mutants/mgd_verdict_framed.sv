// Verdict unit with legal framing and a reset in the first cycle, for the equivalence proof of its mutants
module mgd_verdict_framed
  import mgd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                scan_valid,
    input  logic                                scan_last,
    input  scan_packet_t                        scan_packet,
    input  lane_event_t  [EVENTS_PER_CYCLE-1:0] scan_events,
    input  port_range_t                         port_ranges             [EPOCHS][PORT_RANGES],
    output logic                                verdict_valid,
    output verdict_t                            verdict,
    output logic                                verdict_unrecorded_valid,
    output logic         [   EVENT_COUNT_W-1:0] verdict_unrecorded
);

  // The proof starts from reset, so the first cycle holds it
  logic started_q = 1'b0;
  logic unit_rst_n;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign unit_rst_n = rst_n && started_q;

  // A scan cycle opens a packet exactly when none is open, as the scan
  // feeder sends them and the bound checker asserts (a_first_opens,
  // a_inside_packet). Deriving scan_first here keeps every input sequence
  // legal without assumptions.
  logic in_packet_q;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      in_packet_q <= 1'b0;
    end else if (scan_valid) begin
      in_packet_q <= !scan_last;
    end
  end

  mgd_verdict_unit u_unit (
      .clk                     (clk),
      .rst_n                   (unit_rst_n),
      .scan_valid              (scan_valid),
      .scan_first              (!in_packet_q),
      .scan_last               (scan_last),
      .scan_packet             (scan_packet),
      .scan_events             (scan_events),
      .port_ranges             (port_ranges),
      .verdict_valid           (verdict_valid),
      .verdict                 (verdict),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded      (verdict_unrecorded)
  );

endmodule
