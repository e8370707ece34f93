// Parser pipeline types and header field helpers
package mgd_parser_pkg;

  import mgd_pkg::*;

  // Parse window
  localparam int unsigned WINDOW_BYTES = PARSE_WINDOW_BYTES;
  localparam int unsigned WINDOW_BEATS = WINDOW_BYTES / BEAT_BYTES;
  localparam int unsigned WINDOW_WORDS = WINDOW_BYTES / 4;
  localparam int unsigned WORD_INDEX_W = $clog2(WINDOW_WORDS);
  localparam int unsigned BEAT_COUNT_W = PKT_LEN_W - $clog2(BEAT_BYTES);

  // A frame's window is read until three cycles after its last beat, and
  // frame starts are at least two cycles apart. The frame two places behind
  // therefore starts writing a slot no earlier than the cycle of that last
  // read, and two slots are enough.
  localparam int unsigned WINDOW_SLOTS = 2;
  localparam int unsigned SLOT_W = $clog2(WINDOW_SLOTS);

  // Offsets of headers inside the window, and header ends that may run past it
  localparam int unsigned OFFSET_W = $clog2(WINDOW_BYTES) + 1;
  localparam int unsigned END_W = 12;
  localparam logic [END_W-1:0] WINDOW_END = END_W'(WINDOW_BYTES);

  // Ethernet
  localparam int unsigned ETHERNET_BYTES = 14;
  localparam int unsigned VLAN_BYTES = 4;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETHERTYPE_QINQ = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;

  // IP and L4
  localparam int unsigned IPV4_BYTES = 20;
  localparam int unsigned IPV6_BYTES = 40;
  localparam int unsigned TCP_BYTES = 20;
  localparam int unsigned UDP_BYTES = 8;
  localparam int unsigned FRAGMENT_BYTES = 8;
  localparam int unsigned EXTENSION_MIN_BYTES = 8;
  localparam logic [7:0] PROTOCOL_TCP = 8'd6;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;
  localparam logic [7:0] NEXT_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] NEXT_ROUTING = 8'd43;
  localparam logic [7:0] NEXT_FRAGMENT = 8'd44;
  localparam logic [7:0] NEXT_DESTINATION = 8'd60;

  // IPv4 addresses are carried as IPv4-mapped IPv6 addresses
  localparam logic [95:0] IPV4_MAPPED_PREFIX = 96'h0000_0000_0000_0000_0000_ffff;

  typedef logic [WINDOW_BYTES-1:0][7:0] window_t;
  typedef window_t [WINDOW_SLOTS-1:0] windows_t;

  // Fields of a frame that wait in its slot until the descriptor is built
  typedef struct packed {
    pkt_id_t id;
    logic [PORT_W-1:0] port;
    logic [63:0] timestamp;
  } frame_info_t;

  typedef frame_info_t [WINDOW_SLOTS-1:0] frame_infos_t;

  // State of one frame in the header walk
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [PKT_LEN_W-1:0] frame_len;
    logic mac_error;
    logic done;
    pkt_class_e pkt_class;
    logic [1:0] tags;
    logic third_tag;
    logic [15:0] ethertype;
    logic ipv6;
    logic [7:0] next_header;
    logic [OFFSET_W-1:0] offset;
    logic [OFFSET_W-1:0] ext_offset;
    logic [PKT_LEN_W-1:0] ip_end;
  } parse_state_t;

  // Every header starts at an offset of 2 mod 4 (Ethernet and VLAN tags end
  // there, and IP, extension and L4 lengths are multiples of four), so a
  // header word is one of 64 aligned words and no byte shifter is needed.
  /* verilator lint_off UNUSEDSIGNAL */  // offset bits 1:0 are always 2, bit 8 means past the window
  function automatic logic [31:0] window_word(input window_t window,
                                              input logic [OFFSET_W-1:0] offset);
    logic [31:0] word;
    logic [WORD_INDEX_W-1:0] index;
    int unsigned base;
    word  = '0;
    index = offset[WORD_INDEX_W+1:2];
    for (int unsigned w = 0; w < WINDOW_WORDS; w++) begin
      if (index == WORD_INDEX_W'(w)) begin
        base = 4 * w + 2;
        for (int unsigned b = 0; b < 4; b++) begin
          if (base + b < WINDOW_BYTES) begin
            word[31-8*b-:8] = window[base+b];
          end
        end
      end
    end
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [31:0] slot_word(input windows_t windows, input logic [SLOT_W-1:0] slot,
                                            input logic [OFFSET_W-1:0] offset);
    return window_word(windows[slot], offset);
  endfunction

  function automatic logic [OFFSET_W-1:0] ip_offset(input logic [1:0] tags);
    return OFFSET_W'(ETHERNET_BYTES) + OFFSET_W'(VLAN_BYTES) * OFFSET_W'(tags);
  endfunction

  function automatic logic is_extension(input logic [7:0] next_header);
    return next_header == NEXT_HOP_BY_HOP || next_header == NEXT_ROUTING ||
        next_header == NEXT_FRAGMENT || next_header == NEXT_DESTINATION;
  endfunction

endpackage
