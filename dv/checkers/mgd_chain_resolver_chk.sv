// Bound checker of mgd_chain_resolver
module mgd_chain_resolver_chk (
    input logic clk,
    input logic rst_n,
    input logic window_valid,
    input logic window_first,
    input logic window_last,
    input logic lanes_push,
    input logic lanes_in_ready,
    input logic lanes_pop,
    input logic lanes_out_valid,
    input logic states_push,
    input logic states_in_ready,
    input logic states_pop,
    input logic states_out_valid,
    input logic packet_push,
    input logic packet_in_ready,
    input logic packet_pop,
    input logic packet_out_valid,
    input logic tail_push,
    input logic tail_in_ready,
    input logic tail_pop,
    input logic tail_out_valid,
    input logic carry_push,
    input logic carry_in_ready,
    input logic carry_pop,
    input logic carry_out_valid,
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

  // Packet queues never overflow and are never read empty
  a_lanes_push :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_push |-> lanes_in_ready);
  a_lanes_pop :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_pop |-> lanes_out_valid);
  a_states_push :
  assert property (@(posedge clk) disable iff (!rst_n) states_push |-> states_in_ready);
  a_states_pop :
  assert property (@(posedge clk) disable iff (!rst_n) states_pop |-> states_out_valid);
  a_packet_push :
  assert property (@(posedge clk) disable iff (!rst_n) packet_push |-> packet_in_ready);
  a_packet_pop :
  assert property (@(posedge clk) disable iff (!rst_n) packet_pop |-> packet_out_valid);
  a_tail_push :
  assert property (@(posedge clk) disable iff (!rst_n) tail_push |-> tail_in_ready);
  a_tail_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tail_pop |-> tail_out_valid);
  a_carry_push :
  assert property (@(posedge clk) disable iff (!rst_n) carry_push |-> carry_in_ready);
  a_carry_pop :
  assert property (@(posedge clk) disable iff (!rst_n) carry_pop |-> carry_out_valid);

  // One carry and one done pulse per packet, with its last events
  a_carry_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) carry_valid |-> scan_last);
  a_done_at_last :
  assert property (@(posedge clk) disable iff (!rst_n) scan_done_pulse == scan_last);

endmodule

bind mgd_chain_resolver mgd_chain_resolver_chk u_mgd_chain_resolver_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .window_valid    (window_meta.valid),
    .window_first    (window_meta.first),
    .window_last     (window_meta.last),
    .lanes_push      (window_first),
    .lanes_in_ready  (lanes_in_ready),
    .lanes_pop       (detect_first),
    .lanes_out_valid (lanes_out_valid),
    .states_push     (detect_first),
    .states_in_ready (states_in_ready),
    .states_pop      (issue_first),
    .states_out_valid(states_out_valid),
    .packet_push     (window_first),
    .packet_in_ready (packet_in_ready),
    .packet_pop      (event_last),
    .packet_out_valid(packet_out_valid),
    .tail_push       (window_last),
    .tail_in_ready   (tail_in_ready),
    .tail_pop        (event_last),
    .tail_out_valid  (tail_out_valid),
    .carry_push      (result_last),
    .carry_in_ready  (carry_in_ready),
    .carry_pop       (event_last),
    .carry_out_valid (carry_out_valid),
    .scan_valid      (scan_valid),
    .scan_first      (scan_first),
    .scan_last       (scan_last),
    .carry_valid     (carry_valid),
    .scan_done_pulse (scan_done_pulse)
);
