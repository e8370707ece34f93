// Header walk stage: TCP or UDP header, the end of the IPv6 chain, and the
// descriptor
//
// This is the last stage that reads the frame's slot, so the IP addresses are
// taken from it here, at the three possible IP offsets, together with the
// fields that wait in the slot.
module mgd_parser_l4
  import mgd_pkg::*;
  import mgd_parser_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         walk_valid_in,
    input  parse_state_t walk_state_in,
    input  windows_t     walk_windows,
    input  frame_infos_t walk_frames,
    output logic         finish_valid,
    output pkt_desc_t    finish_desc
);

  localparam int unsigned ADDRESS_WORDS = 8;
  localparam int unsigned ADDRESS_START = 8;

  logic [OFFSET_W-1:0] offset;
  logic [31:0] word_ports;
  logic [31:0] word_second;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits and urgent pointer
  logic [31:0] word_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] data_offset;
  logic [END_W-1:0] tcp_fixed_end;
  logic [END_W-1:0] tcp_header_end;
  logic [END_W-1:0] udp_end;
  logic [PKT_LEN_W-1:0] udp_span;
  logic [PKT_LEN_W-1:0] frame_len;
  logic [PKT_LEN_W-1:0] ip_end;

  /* verilator lint_off UNUSEDSIGNAL */  // walk-only fields end at this stage
  parse_state_t state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] src_port;
  logic [15:0] dst_port;
  logic [31:0] tcp_seq;
  logic [7:0] tcp_flags;
  logic [OFFSET_W-1:0] payload_offset;
  logic [OFFSET_W-1:0] address_offset;
  logic [31:0] address_word[ADDRESS_WORDS];
  logic [127:0] src_ip;
  logic [127:0] dst_ip;
  frame_info_t frame;
  logic scanned;
  pkt_desc_t desc;

  assign offset = walk_state_in.offset;
  assign frame_len = walk_state_in.frame_len;
  assign ip_end = walk_state_in.ip_end;
  assign word_ports = slot_word(walk_windows, walk_state_in.slot, offset);
  assign word_second = slot_word(walk_windows, walk_state_in.slot, offset + OFFSET_W'(4));
  assign word_flags = slot_word(walk_windows, walk_state_in.slot, offset + OFFSET_W'(12));
  assign data_offset = word_flags[31:28];

  // Header ends
  assign tcp_fixed_end = END_W'(offset) + END_W'(TCP_BYTES);
  assign tcp_header_end = END_W'(offset) + END_W'({data_offset, 2'b00});
  assign udp_end = END_W'(offset) + END_W'(UDP_BYTES);
  assign udp_span = ip_end - PKT_LEN_W'(offset);

  // Walk step
  always_comb begin
    state = walk_state_in;
    src_port = '0;
    dst_port = '0;
    tcp_seq = '0;
    tcp_flags = '0;
    payload_offset = '0;
    if (!walk_state_in.done) begin
      state.done = 1'b1;
      if (walk_state_in.ipv6 && is_extension(walk_state_in.next_header)) begin
        state.pkt_class = CLASS_TOO_DEEP;
      end else if (walk_state_in.next_header == PROTOCOL_TCP) begin
        if (tcp_fixed_end > WINDOW_END) begin
          state.pkt_class = CLASS_TOO_DEEP;
        end else if (PKT_LEN_W'(tcp_fixed_end) > frame_len) begin
          state.pkt_class = CLASS_TRUNCATED;
        end else if (data_offset < 4'd5) begin
          state.pkt_class = CLASS_BAD_LENGTH;
        end else if (tcp_header_end > WINDOW_END) begin
          state.pkt_class = CLASS_TOO_DEEP;
        end else if (PKT_LEN_W'(tcp_header_end) > frame_len) begin
          state.pkt_class = CLASS_TRUNCATED;
        end else if (PKT_LEN_W'(tcp_header_end) > ip_end) begin
          state.pkt_class = CLASS_BAD_LENGTH;
        end else begin
          state.pkt_class = CLASS_TCP;
          src_port = word_ports[31:16];
          dst_port = word_ports[15:0];
          tcp_seq = word_second;
          tcp_flags = word_flags[23:16];
          payload_offset = OFFSET_W'(tcp_header_end);
        end
      end else if (walk_state_in.next_header == PROTOCOL_UDP) begin
        if (udp_end > WINDOW_END) begin
          state.pkt_class = CLASS_TOO_DEEP;
        end else if (PKT_LEN_W'(udp_end) > frame_len) begin
          state.pkt_class = CLASS_TRUNCATED;
        end else if ((PKT_LEN_W'(udp_end) > ip_end) ||
                     (PKT_LEN_W'(word_second[31:16]) != udp_span) ||
                     (word_second[31:16 + PKT_LEN_W] != '0)) begin
          state.pkt_class = CLASS_BAD_LENGTH;
        end else begin
          state.pkt_class = CLASS_UDP;
          src_port = word_ports[31:16];
          dst_port = word_ports[15:0];
          payload_offset = OFFSET_W'(udp_end);
        end
      end else begin
        state.pkt_class = CLASS_NOT_L4;
      end
    end
  end

  // IP addresses, from the words 8 to 39 bytes into the IP header
  assign address_offset = ip_offset(walk_state_in.tags) + OFFSET_W'(ADDRESS_START);

  for (genvar w = 0; w < ADDRESS_WORDS; w++) begin : g_address
    assign address_word[w] = slot_word(
        walk_windows, walk_state_in.slot, address_offset + OFFSET_W'(4 * w)
    );
  end

  always_comb begin
    if (walk_state_in.ipv6) begin
      src_ip = {address_word[0], address_word[1], address_word[2], address_word[3]};
      dst_ip = {address_word[4], address_word[5], address_word[6], address_word[7]};
    end else begin
      src_ip = {IPV4_MAPPED_PREFIX, address_word[1]};
      dst_ip = {IPV4_MAPPED_PREFIX, address_word[2]};
    end
  end

  // Descriptor
  assign frame = walk_frames[walk_state_in.slot];
  assign scanned = !state.mac_error &&
      ((state.pkt_class == CLASS_TCP) || (state.pkt_class == CLASS_UDP));

  always_comb begin
    desc = '0;
    desc.id = frame.id;
    desc.port = frame.port;
    desc.pkt_class = state.mac_error ? CLASS_MAC_ERROR : state.pkt_class;
    desc.pkt_len = state.frame_len;
    desc.timestamp = frame.timestamp;
    if (scanned) begin
      desc.tuple.src_ip = src_ip;
      desc.tuple.dst_ip = dst_ip;
      desc.tuple.protocol = state.next_header;
      desc.tuple.ipv6 = state.ipv6;
      desc.tuple.src_port = src_port;
      desc.tuple.dst_port = dst_port;
      desc.payload_offset = PKT_LEN_W'(payload_offset);
      desc.payload_len = state.ip_end - PKT_LEN_W'(payload_offset);
    end
    if (scanned && (state.pkt_class == CLASS_TCP)) begin
      desc.tcp_seq   = tcp_seq;
      desc.tcp_flags = tcp_flags;
    end
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_valid <= 1'b0;
    end else begin
      finish_valid <= walk_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid_in) begin
      finish_desc <= desc;
    end
  end

endmodule
