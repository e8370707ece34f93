// Header walk stage: Ethernet checks, the IPv4 or IPv6 fixed header and the
// first two IPv6 extension headers
//
// The IP header sits at one of three offsets, so its words and the word after
// an IPv6 fixed header come from short multiplexers, and the first extension
// header runs beside the IP checks. The words of the second and third
// extension headers are read at computed offsets, the third for the next stage.
module mgd_parser_ip
  import mgd_pkg::*;
  import mgd_parser_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                walk_valid_s0,
    input  parse_state_t        walk_state_s0,
    input  windows_t            walk_windows,
    output logic                walk_valid_s1,
    output parse_state_t        walk_state_s1,
    output logic         [31:0] walk_word_s1
);

  localparam int unsigned SUM_W = 17;
  localparam int unsigned HEADER_WORDS = 3;
  localparam logic [PKT_LEN_W-1:0] FRAME_MIN = PKT_LEN_W'(MIN_PKT_BYTES);
  localparam logic [PKT_LEN_W-1:0] FRAME_MAX = PKT_LEN_W'(MAX_PKT_BYTES);

  logic [OFFSET_W-1:0] offset;
  logic [SUM_W-1:0] frame_len;
  logic [31:0] word[HEADER_WORDS];
  logic [31:0] ext0_word;
  logic [3:0] version;
  logic [3:0] ihl;
  logic [SUM_W-1:0] ihl_bytes;
  logic [SUM_W-1:0] v4_total_len;
  logic v4_more_fragments;
  logic [12:0] v4_fragment_offset;
  logic [SUM_W-1:0] v4_fixed_end;
  logic [SUM_W-1:0] v4_header_end;
  logic [SUM_W-1:0] v4_ip_end;
  logic [SUM_W-1:0] v6_fixed_end;
  logic [SUM_W-1:0] v6_ip_end;
  logic [SUM_W-1:0] ethernet_end;

  parse_state_t state;
  parse_state_t state_ext0;
  parse_state_t state_ext1;
  logic [OFFSET_W-1:0] ext0_offset;
  logic [OFFSET_W-1:0] ext1_offset;
  logic [OFFSET_W-1:0] ext2_offset;
  /* verilator lint_off UNUSEDSIGNAL */  // capture works out the end of the first
  logic [OFFSET_W-1:0] ext1_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] ext1_word;

  assign offset = walk_state_s0.offset;
  assign frame_len = SUM_W'(walk_state_s0.frame_len);

  for (genvar w = 0; w < HEADER_WORDS; w++) begin : g_words
    assign word[w] = slot_word(walk_windows, walk_state_s0.slot, offset + OFFSET_W'(4 * w));
  end
  assign ext0_offset = offset + OFFSET_W'(IPV6_BYTES);
  assign ext0_word = slot_word(walk_windows, walk_state_s0.slot, ext0_offset);

  // Header fields
  assign version = word[0][31:28];
  assign ihl = word[0][27:24];
  assign ihl_bytes = SUM_W'({ihl, 2'b00});
  assign v4_total_len = SUM_W'(word[0][15:0]);
  assign v4_more_fragments = word[1][13];
  assign v4_fragment_offset = word[1][12:0];

  // Header ends
  assign ethernet_end = SUM_W'(offset);
  assign v4_fixed_end = SUM_W'(offset) + SUM_W'(IPV4_BYTES);
  assign v4_header_end = SUM_W'(offset) + ihl_bytes;
  assign v4_ip_end = SUM_W'(offset) + v4_total_len;
  assign v6_fixed_end = SUM_W'(offset) + SUM_W'(IPV6_BYTES);
  assign v6_ip_end = v6_fixed_end + SUM_W'(word[1][31:16]);

  // Walk step. A frame outside the legal lengths is a MAC error as well.
  always_comb begin
    state = walk_state_s0;
    state.mac_error = walk_state_s0.mac_error || (walk_state_s0.frame_len < FRAME_MIN) ||
        (walk_state_s0.frame_len > FRAME_MAX);
    if (!walk_state_s0.done) begin
      if (ethernet_end > frame_len) begin
        state.done = 1'b1;
        state.pkt_class = CLASS_TRUNCATED;
      end else if (walk_state_s0.third_tag) begin
        state.done = 1'b1;
        state.pkt_class = CLASS_TOO_DEEP;
      end else if (walk_state_s0.ethertype == ETHERTYPE_IPV4) begin
        if (v4_fixed_end > frame_len) begin
          state.done = 1'b1;
          state.pkt_class = CLASS_TRUNCATED;
        end else if (version != 4'd4) begin
          state.done = 1'b1;
          state.pkt_class = CLASS_NOT_IP;
        end else begin
          state.next_header = word[2][23:16];
          state.offset = OFFSET_W'(v4_header_end);
          state.ip_end = PKT_LEN_W'(v4_ip_end);
          state.done = 1'b1;
          if (ihl < 4'd5) begin
            state.pkt_class = CLASS_BAD_LENGTH;
          end else if (v4_header_end > frame_len) begin
            state.pkt_class = CLASS_TRUNCATED;
          end else if ((v4_total_len < ihl_bytes) || (v4_ip_end > frame_len)) begin
            state.pkt_class = CLASS_BAD_LENGTH;
          end else if (v4_more_fragments || (v4_fragment_offset != '0)) begin
            state.pkt_class = CLASS_FRAGMENT;
          end else begin
            state.done = 1'b0;
          end
        end
      end else if (walk_state_s0.ethertype == ETHERTYPE_IPV6) begin
        if (v6_fixed_end > frame_len) begin
          state.done = 1'b1;
          state.pkt_class = CLASS_TRUNCATED;
        end else if (version != 4'd6) begin
          state.done = 1'b1;
          state.pkt_class = CLASS_NOT_IP;
        end else begin
          state.ipv6 = 1'b1;
          state.next_header = word[1][15:8];
          state.offset = OFFSET_W'(v6_fixed_end);
          state.ip_end = PKT_LEN_W'(v6_ip_end);
          if (v6_ip_end > frame_len) begin
            state.done = 1'b1;
            state.pkt_class = CLASS_BAD_LENGTH;
          end
        end
      end else begin
        state.done = 1'b1;
        state.pkt_class = CLASS_NOT_IP;
      end
    end
  end

  // First extension header, from the word after the IPv6 fixed header
  mgd_parser_ext u_ext0 (
      .walk_state_in(state),
      .header_offset(ext0_offset),
      .header_word(ext0_word),
      .walk_state_out(state_ext0),
      .next_offset(ext1_end)
  );

  // Second extension header
  assign ext1_offset = walk_state_s0.ext_offset;
  assign ext1_word   = slot_word(walk_windows, walk_state_s0.slot, ext1_offset);

  mgd_parser_ext u_ext1 (
      .walk_state_in(state_ext0),
      .header_offset(ext1_offset),
      .header_word(ext1_word),
      .walk_state_out(state_ext1),
      .next_offset(ext2_offset)
  );

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_s1 <= 1'b0;
    end else begin
      walk_valid_s1 <= walk_valid_s0;
    end
  end

  // The third extension header's word is read here, a stage early, to keep
  // two window reads in a row out of the next stage. It is read wherever the
  // second header ends and used only where that header passed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_s1 <= '0;
    end else if (walk_valid_s0) begin
      walk_state_s1 <= state_ext1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid_s0) begin
      walk_word_s1 <= slot_word(walk_windows, walk_state_s0.slot, ext2_offset);
    end
  end

endmodule
