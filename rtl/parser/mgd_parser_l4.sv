// Header walk stage: TCP or UDP header, and the end of the IPv6 chain
module mgd_parser_l4
  import mgd_pkg::*;
  import mgd_parser_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         walk_valid_in,
    input  parse_state_t walk_state_in,
    input  window_t      walk_window_in,
    output logic         walk_valid_out,
    output parse_state_t walk_state_out
);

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

  parse_state_t state;

  assign offset = walk_state_in.offset;
  assign frame_len = walk_state_in.frame_len;
  assign ip_end = walk_state_in.ip_end;
  assign word_ports = window_word(walk_window_in, offset);
  assign word_second = window_word(walk_window_in, offset + OFFSET_W'(4));
  assign word_flags = window_word(walk_window_in, offset + OFFSET_W'(12));
  assign data_offset = word_flags[31:28];

  // Header ends
  assign tcp_fixed_end = END_W'(offset) + END_W'(TCP_BYTES);
  assign tcp_header_end = END_W'(offset) + END_W'({data_offset, 2'b00});
  assign udp_end = END_W'(offset) + END_W'(UDP_BYTES);
  assign udp_span = ip_end - PKT_LEN_W'(offset);

  // Walk step
  always_comb begin
    state = walk_state_in;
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
          state.src_port = word_ports[31:16];
          state.dst_port = word_ports[15:0];
          state.tcp_seq = word_second;
          state.tcp_flags = word_flags[23:16];
          state.payload_offset = OFFSET_W'(tcp_header_end);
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
          state.src_port = word_ports[31:16];
          state.dst_port = word_ports[15:0];
          state.payload_offset = OFFSET_W'(udp_end);
        end
      end else begin
        state.pkt_class = CLASS_NOT_L4;
      end
    end
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_out <= 1'b0;
    end else begin
      walk_valid_out <= walk_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid_in) begin
      walk_state_out <= state;
    end
  end

endmodule
