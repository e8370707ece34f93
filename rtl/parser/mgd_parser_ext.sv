// Header walk step: one IPv6 extension header, given the word at its offset
//
// Two steps run back to back in one cycle, so the step does not wait for the
// offset chosen by the step before. It takes header_offset, the end of the
// previous header whether or not that header passed its checks, and gives its
// own end the same way on next_offset. The step acts only when the previous
// one passed, and then header_offset equals the offset in walk_state_in.
module mgd_parser_ext
  import mgd_pkg::*;
  import mgd_parser_pkg::*;
(
    input  parse_state_t                walk_state_in,
    input  logic         [OFFSET_W-1:0] header_offset,
    input  logic         [        31:0] header_word,
    output parse_state_t                walk_state_out,
    output logic         [OFFSET_W-1:0] next_offset
);

  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the fragment header
  logic [31:0] word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [END_W-1:0] header_len;
  logic [END_W-1:0] header_end;
  logic fragment_header;
  logic [END_W-1:0] minimum_end;
  logic [12:0] fragment_offset;
  logic more_fragments;

  parse_state_t state;

  assign word = header_word;
  assign fragment_header = walk_state_in.next_header == NEXT_FRAGMENT;
  assign fragment_offset = word[15:3];
  assign more_fragments = word[0];
  assign header_len = fragment_header ? END_W'(FRAGMENT_BYTES) :
      END_W'({word[23:16], 3'b000}) + END_W'(EXTENSION_MIN_BYTES);
  assign header_end = END_W'(header_offset) + header_len;
  assign minimum_end = END_W'(header_offset) + END_W'(EXTENSION_MIN_BYTES);

  // Walk step
  always_comb begin
    state = walk_state_in;
    if (!walk_state_in.done && walk_state_in.ipv6 && is_extension(walk_state_in.next_header)) begin
      // The smallest header is checked first, so the length byte is read
      // only once it lies inside the frame.
      if (minimum_end > WINDOW_END) begin
        state.done = 1'b1;
        state.pkt_class = CLASS_TOO_DEEP;
      end else if (PKT_LEN_W'(minimum_end) > walk_state_in.frame_len) begin
        state.done = 1'b1;
        state.pkt_class = CLASS_TRUNCATED;
      end else if (header_end > WINDOW_END) begin
        state.done = 1'b1;
        state.pkt_class = CLASS_TOO_DEEP;
      end else if (PKT_LEN_W'(header_end) > walk_state_in.frame_len) begin
        state.done = 1'b1;
        state.pkt_class = CLASS_TRUNCATED;
      end else if (PKT_LEN_W'(header_end) > walk_state_in.ip_end) begin
        state.done = 1'b1;
        state.pkt_class = CLASS_BAD_LENGTH;
      end else begin
        state.next_header = word[31:24];
        state.offset = OFFSET_W'(header_end);
        if (fragment_header && (more_fragments || (fragment_offset != '0))) begin
          state.done = 1'b1;
          state.pkt_class = CLASS_FRAGMENT;
        end
      end
    end
  end

  assign walk_state_out = state;
  assign next_offset = OFFSET_W'(header_end);

endmodule
