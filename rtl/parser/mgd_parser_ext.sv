// Header walk stage: one IPv6 extension header
module mgd_parser_ext
  import mgd_pkg::*;
  import mgd_parser_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         walk_valid_in,
    input  parse_state_t walk_state_in,
    input  window_t      walk_window_in,
    output logic         walk_valid_out,
    output parse_state_t walk_state_out,
    output window_t      walk_window_out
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

  assign word = window_word(walk_window_in, walk_state_in.offset);
  assign fragment_header = walk_state_in.next_header == NEXT_FRAGMENT;
  assign fragment_offset = word[15:3];
  assign more_fragments = word[0];
  assign header_len = fragment_header ? END_W'(FRAGMENT_BYTES) :
      END_W'({word[23:16], 3'b000}) + END_W'(EXTENSION_MIN_BYTES);
  assign header_end = END_W'(walk_state_in.offset) + header_len;
  assign minimum_end = END_W'(walk_state_in.offset) + END_W'(EXTENSION_MIN_BYTES);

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
      walk_state_out  <= state;
      walk_window_out <= walk_window_in;
    end
  end

endmodule
