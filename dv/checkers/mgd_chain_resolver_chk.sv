// Bound checker of mgd_chain_records, the chain resolver's packet records
module mgd_chain_resolver_chk (
    input logic clk,
    input logic rst_n,
    input logic window_valid,
    input logic window_first,
    input logic window_last,
    input logic detect_first,
    input logic issue_first,
    input logic event_first,
    input logic event_last,
    input logic lanes_out_valid,
    input logic states_out_valid,
    input logic packet_out_valid,
    input logic tail_out_valid,
    input logic carry_out_valid,
    input logic [5:0] packets_q,
    input logic scan_valid,
    input logic scan_first,
    input logic scan_last,
    input logic carry_valid,
    input logic scan_done_pulse
);

  logic window_open_q;
  logic scan_open_q;

  // Packet framing at the window stage and at the event outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open_q <= 1'b0;
      scan_open_q   <= 1'b0;
    end else begin
      if (window_valid) window_open_q <= !window_last;
      if (scan_valid) scan_open_q <= !scan_last;
    end
  end

  a_window_first :
  assert property (@(posedge clk) disable iff (!rst_n) window_valid |-> (window_first == !window_open_q));
  a_window_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) window_open_q |-> window_valid);
  a_scan_first :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> (scan_first == !scan_open_q));
  a_scan_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) scan_open_q |-> scan_valid);

  // Every packet record arrives with the stage that reads it
  a_lanes_arrive :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_out_valid == detect_first);
  a_states_arrive :
  assert property (@(posedge clk) disable iff (!rst_n) states_out_valid == issue_first);
  a_packet_arrive :
  assert property (@(posedge clk) disable iff (!rst_n) packet_out_valid == event_first);
  a_tail_arrive :
  assert property (@(posedge clk) disable iff (!rst_n) tail_out_valid == event_last);
  a_carry_arrive :
  assert property (@(posedge clk) disable iff (!rst_n) carry_out_valid == event_last);
  a_packets_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(packets_q) <= 32);

  // One carry and one done pulse per packet, with its last events
  a_carry_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) carry_valid |-> scan_last);
  a_done_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done_pulse == scan_last);

endmodule

bind mgd_chain_records mgd_chain_resolver_chk u_mgd_chain_resolver_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .window_valid    (window_meta.valid),
    .window_first    (window_meta.first),
    .window_last     (window_meta.last),
    .detect_first    (detect_first),
    .issue_first     (issue_first),
    .event_first     (event_first),
    .event_last      (event_last),
    .lanes_out_valid (lanes_out_valid),
    .states_out_valid(states_out_valid),
    .packet_out_valid(packet_out_valid),
    .tail_out_valid  (tail_out_valid),
    .carry_out_valid (carry_out_valid),
    .packets_q       (packets_q),
    .scan_valid      (scan_valid),
    .scan_first      (scan_first),
    .scan_last       (scan_last),
    .carry_valid     (carry_valid),
    .scan_done_pulse (scan_done_pulse)
);
