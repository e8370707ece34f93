// Frame capture: the first four beats, frame length, and the Ethernet and VLAN
// tags taken from the first beat
//
// Each frame writes its first four beats into one window slot, and the slots
// are taken in turn, one per frame. The walk stages read the slot by offset
// until the descriptor is built, so the window is stored once. The identity,
// port and timestamp wait in the slot as well.
module mgd_parser_capture
  import mgd_pkg::*;
  import mgd_parser_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ingress_beat_valid,
    input  logic          [    DATA_W-1:0] ingress_data,
    input  logic          [BEAT_BYTES-1:0] ingress_keep,
    input  logic                           ingress_last,
    input  ingress_user_t                  ingress_user,
    input  pkt_id_t                        ingress_id,
    input  logic          [          63:0] time_ns,
    output logic                           capture_start,
    output logic                           capture_valid_s0,
    output parse_state_t                   capture_state_s0,
    output windows_t                       capture_windows,
    output frame_infos_t                   capture_frames
);

  localparam logic [BEAT_COUNT_W-1:0] BEAT_COUNT_MAX = '1;
  localparam int unsigned KEEP_COUNT_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned LENGTH_SUM_W = PKT_LEN_W + 1;
  localparam logic [LENGTH_SUM_W-1:0] LENGTH_MAX = LENGTH_SUM_W'({PKT_LEN_W{1'b1}});

  logic [BEAT_COUNT_W-1:0] beat_count_q;
  logic frame_first;
  logic frame_last;
  logic [KEEP_COUNT_W-1:0] keep_count;
  logic [LENGTH_SUM_W-1:0] length_sum;
  logic [PKT_LEN_W-1:0] frame_len;
  logic [7:0] beat_bytes[BEAT_BYTES];

  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] frame_slot_q;
  frame_infos_t frame_info_q;
  logic [1:0] frame_tags_q;
  logic frame_third_tag_q;
  logic [15:0] frame_ethertype_q;
  logic [PKT_LEN_W-1:0] frame_len_q;
  logic frame_mac_error_q;
  logic valid_q;
  windows_t window_q;

  logic [15:0] type_outer;
  logic [15:0] type_inner;
  logic [15:0] type_third;
  logic tag_outer;
  logic tag_inner;
  logic tag_third;
  logic [1:0] tags;
  logic [15:0] ethertype;
  logic [OFFSET_W-1:0] ip_start;
  logic [7:0] v6_next_header;
  logic [7:0] ext_length;
  logic [OFFSET_W-1:0] ext_offset;
  logic [OFFSET_W-1:0] frame_ext_offset_q;

  assign frame_first = ingress_beat_valid && (beat_count_q == '0);
  assign frame_last = ingress_beat_valid && ingress_last;
  assign capture_start = frame_first;

  // Beat counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (ingress_beat_valid) begin
      if (ingress_last) begin
        beat_count_q <= '0;
      end else if (beat_count_q != BEAT_COUNT_MAX) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
    end
  end

  // Frame length, saturated
  assign keep_count = KEEP_COUNT_W'($countones(ingress_keep));
  assign length_sum = {beat_count_q, 6'd0} + LENGTH_SUM_W'(keep_count);
  assign frame_len  = (length_sum > LENGTH_MAX) ? PKT_LEN_W'(LENGTH_MAX) : PKT_LEN_W'(length_sum);

  // VLAN tags from the first beat
  for (genvar b = 0; b < BEAT_BYTES; b++) begin : g_beat_bytes
    assign beat_bytes[b] = ingress_data[8*b+:8];
  end

  assign type_outer = {beat_bytes[12], beat_bytes[13]};
  assign type_inner = {beat_bytes[16], beat_bytes[17]};
  assign type_third = {beat_bytes[20], beat_bytes[21]};
  assign tag_outer  = (type_outer == ETHERTYPE_VLAN) || (type_outer == ETHERTYPE_QINQ);
  assign tag_inner  = (type_inner == ETHERTYPE_VLAN) || (type_inner == ETHERTYPE_QINQ);
  assign tag_third  = (type_third == ETHERTYPE_VLAN) || (type_third == ETHERTYPE_QINQ);

  always_comb begin
    tags = 2'd0;
    ethertype = type_outer;
    if (tag_outer) begin
      tags = 2'd1;
      ethertype = type_inner;
      if (tag_inner) begin
        tags = 2'd2;
        ethertype = type_third;
      end
    end
  end

  // Slot of the frame in capture, advanced after its last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (frame_last) begin
      slot_q <= (slot_q == SLOT_W'(WINDOW_SLOTS - 1)) ? '0 : slot_q + 1'b1;
    end
  end

  // End of the first extension header, taken from the first beat as if the
  // IPv6 next header were one. The IP stage reads the second extension
  // header in its own cycle, so this keeps the first one's length off that
  // address path. The value is used only where the guess holds.
  assign ip_start = ip_offset(tags);

  always_comb begin
    v6_next_header = beat_bytes[ETHERNET_BYTES+6];
    ext_length = beat_bytes[ETHERNET_BYTES+IPV6_BYTES+1];
    for (int unsigned tag = 1; tag <= 2; tag++) begin
      if (tags == 2'(tag)) begin
        v6_next_header = beat_bytes[ETHERNET_BYTES+VLAN_BYTES*tag+6];
        ext_length = beat_bytes[ETHERNET_BYTES+VLAN_BYTES*tag+IPV6_BYTES+1];
      end
    end
  end

  assign ext_offset = ip_start + OFFSET_W'(IPV6_BYTES) + ((v6_next_header == NEXT_FRAGMENT) ?
      OFFSET_W'(FRAGMENT_BYTES) : OFFSET_W'({ext_length, 3'b000}) + OFFSET_W'(EXTENSION_MIN_BYTES));

  // First-beat fields
  for (genvar s = 0; s < WINDOW_SLOTS; s++) begin : g_frame_info
    always_ff @(posedge clk) begin
      if (frame_first && (slot_q == SLOT_W'(s))) begin
        frame_info_q[s].id <= ingress_id;
        frame_info_q[s].port <= ingress_user.port;
        frame_info_q[s].timestamp <= time_ns;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_third_tag_q <= 1'b0;
    end else if (frame_first) begin
      frame_third_tag_q <= tag_outer && tag_inner && tag_third;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_first) begin
      frame_tags_q <= tags;
      frame_ethertype_q <= ethertype;
      frame_ext_offset_q <= ext_offset;
    end
  end

  // Last-beat fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_slot_q <= '0;
      frame_mac_error_q <= 1'b0;
    end else if (frame_last) begin
      frame_slot_q <= slot_q;
      frame_mac_error_q <= ingress_user.mac_error;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_last) begin
      frame_len_q <= frame_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= frame_last;
    end
  end

  // Window slots, one quarter per beat
  for (genvar s = 0; s < WINDOW_SLOTS; s++) begin : g_slot
    for (genvar q = 0; q < WINDOW_BEATS; q++) begin : g_window
      always_ff @(posedge clk) begin
        if (ingress_beat_valid && (slot_q == SLOT_W'(s)) && (beat_count_q == BEAT_COUNT_W'(q))) begin
          window_q[s][BEAT_BYTES*q+:BEAT_BYTES] <= ingress_data;
        end
      end
    end
  end

  // Walk state at the start
  always_comb begin
    capture_state_s0 = '0;
    capture_state_s0.slot = frame_slot_q;
    capture_state_s0.frame_len = frame_len_q;
    capture_state_s0.mac_error = frame_mac_error_q;
    capture_state_s0.done = 1'b0;
    capture_state_s0.pkt_class = CLASS_NOT_IP;
    capture_state_s0.third_tag = frame_third_tag_q;
    capture_state_s0.ethertype = frame_ethertype_q;
    capture_state_s0.tags = frame_tags_q;
    capture_state_s0.offset = ip_offset(frame_tags_q);
    capture_state_s0.ext_offset = frame_ext_offset_q;
  end

  assign capture_valid_s0 = valid_q;
  assign capture_windows  = window_q;
  assign capture_frames   = frame_info_q;

endmodule
