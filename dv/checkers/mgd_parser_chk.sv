// Bound checker of mgd_parser
module mgd_parser_chk
  import mgd_pkg::*;
  import mgd_parser_pkg::*;
#(
    parameter  int unsigned DESC_DEPTH = 8,
    localparam int unsigned CREDIT_W   = $clog2(DESC_DEPTH + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ingress_beat_valid,
    input logic         [BEAT_BYTES-1:0] ingress_keep,
    input logic                          ingress_last,
    input logic                          desc_valid,
    input logic                          desc_ready,
    input pkt_desc_t                     desc,
    input logic                          parser_ready,
    input logic                          capture_start,
    input logic         [    SLOT_W-1:0] capture_slot,
    input logic                          walk_valid_ip,
    input parse_state_t                  walk_state_ip,
    input logic                          walk_valid_ext,
    input parse_state_t                  walk_state_ext,
    input logic                          walk_valid_l4_in,
    input parse_state_t                  walk_state_l4_in,
    input logic                          l4_done,
    input logic                          finish_valid,
    input logic                          fifo_in_ready,
    input logic         [  CREDIT_W-1:0] fifo_count,
    input logic         [  CREDIT_W-1:0] credit_used
);

  logic desc_scanned;

  assign desc_scanned = (desc.pkt_class == CLASS_TCP) || (desc.pkt_class == CLASS_UDP);

  // Inputs known
  a_beat_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ingress_beat_valid));
  a_desc_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(desc_ready));

  // Stream rules
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_beat_valid && !ingress_last |-> &ingress_keep);
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_beat_valid && ingress_last |->
      ingress_keep[0] && ((ingress_keep & (ingress_keep + 1'b1)) == '0));
  a_start_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) capture_start |-> parser_ready);

  // Slot reuse: a window write never lands in a slot that a walk stage
  // will still read in a later cycle
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) capture_start |=> !capture_start);
  a_slot_free_ip :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_beat_valid && walk_valid_ip |-> capture_slot != walk_state_ip.slot);
  a_slot_free_ext :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_beat_valid && walk_valid_ext |-> capture_slot != walk_state_ext.slot);

  // Closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !parser_ready && !desc_valid);

  // Descriptor handshake
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc
  ));

  // Credits cover the FIFO
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_used) <= DESC_DEPTH);
  a_credit_covers_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used >= fifo_count);
  a_fifo_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) finish_valid |-> fifo_in_ready);
  a_ready_from_credit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> parser_ready == ((32'(credit_used) < DESC_DEPTH) && !$past(
      capture_start
  )));

  // Header offsets stay word aligned
  a_ip_offset_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_ip && !walk_state_ip.done |-> walk_state_ip.offset[1:0] == 2'b10);
  a_ext_offset_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_ext && !walk_state_ext.done |-> walk_state_ext.offset[1:0] == 2'b10);
  a_l4_offset_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_valid_l4_in && !walk_state_l4_in.done |-> walk_state_l4_in.offset[1:0] == 2'b10);

  // Fixed latency: the descriptor is written four cycles after the last beat
  a_walk_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_beat_valid && ingress_last |-> ##4 finish_valid);
  a_walk_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) finish_valid |-> $past(
      ingress_beat_valid && ingress_last, 4
  ));

  // Every walk ends with a class
  a_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid_l4_in |-> l4_done);

  // Descriptor contents
  a_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !$isunknown(desc));
  a_class_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc.pkt_class <= CLASS_MAC_ERROR);
  a_payload_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_scanned |->
      15'(desc.payload_offset) + 15'(desc.payload_len) <= 15'(desc.pkt_len));
  a_unscanned_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_scanned |->
      desc.tuple == '0 && desc.payload_offset == '0 && desc.payload_len == '0 &&
      desc.tcp_seq == '0 && desc.tcp_flags == '0);
  a_length_classes :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && ((32'(desc.pkt_len) < MIN_PKT_BYTES) || (32'(desc.pkt_len) > MAX_PKT_BYTES))
      |-> desc.pkt_class == CLASS_MAC_ERROR);

  // Cover points
  for (genvar k = 0; k < CLASSES; k++) begin : g_class_cover
    c_class :
    cover property (@(posedge clk) disable iff (!rst_n)
        desc_valid && desc_ready && (desc.pkt_class == pkt_class_e'(k)));
  end
  c_credit_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) !parser_ready);
  // Starts are at least two cycles apart (a_start_spacing), so this is the
  // closest pair
  c_frames_two_apart :
  cover property (@(posedge clk) disable iff (!rst_n)
      capture_start ##1 !capture_start ##1 capture_start);
  c_desc_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) desc_valid && !desc_ready);

  // Test plan cover points
  c_class_truncated :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_ready && desc.pkt_class == CLASS_TRUNCATED);
  c_class_bad_length :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_ready && desc.pkt_class == CLASS_BAD_LENGTH);
  c_class_too_deep :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_ready && desc.pkt_class == CLASS_TOO_DEEP);
  c_class_fragment :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_ready && desc.pkt_class == CLASS_FRAGMENT);
  c_class_mac_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_ready && desc.pkt_class == CLASS_MAC_ERROR);

endmodule

bind mgd_parser mgd_parser_chk #(
    .DESC_DEPTH(DESC_DEPTH)
) u_parser_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingress_beat_valid(ingress_beat_valid),
    .ingress_keep(ingress_keep),
    .ingress_last(ingress_last),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .desc(desc),
    .parser_ready(parser_ready),
    .capture_start(capture_start),
    .capture_slot(u_capture.slot_q),
    .walk_valid_ip(walk_valid[0]),
    .walk_state_ip(walk_state[0]),
    .walk_valid_ext(walk_valid[1]),
    .walk_state_ext(walk_state[1]),
    .walk_valid_l4_in(walk_valid[2]),
    .walk_state_l4_in(walk_state[2]),
    .l4_done(u_l4.state.done),
    .finish_valid(finish_valid),
    .fifo_in_ready(desc_fifo_in_ready),
    .fifo_count(desc_fifo_count),
    .credit_used(credit_used_q)
);
