// Packet parser: classes each frame from its first 256 bytes and issues one
// descriptor after the last beat
//
// The first four beats are captured into a window, and after the last beat
// the frame enters a fixed pipeline of header stages (IP, four IPv6 extension
// headers, TCP or UDP) that carries the window along, so a one-beat frame can
// follow a one-beat frame in the next cycle. desc_valid rises eight cycles
// after the last beat. parser_ready counts every frame from its first beat
// until its descriptor is popped and drops while eight are outstanding, so
// the eight-entry descriptor FIFO never overflows. With desc_ready high that
// still admits eight one-beat frames in nine cycles.
module mgd_parser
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
    output logic                           desc_valid,
    input  logic                           desc_ready,
    output pkt_desc_t                      desc,
    output logic                           parser_ready
);

  localparam int unsigned DESC_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned DESC_W = $bits(pkt_desc_t);
  localparam int unsigned EXT_STAGES = 4;
  localparam logic [CREDIT_W-1:0] CREDIT_LIMIT = CREDIT_W'(DESC_DEPTH);

  logic capture_start;
  logic walk_valid[EXT_STAGES+2];
  parse_state_t walk_state[EXT_STAGES+2];
  window_t walk_window[EXT_STAGES+2];
  logic walk_valid_l4;
  /* verilator lint_off UNUSEDSIGNAL */  // walk-only fields end at the L4 stage
  parse_state_t walk_state_l4;
  /* verilator lint_on UNUSEDSIGNAL */

  pkt_desc_t finish_desc;
  logic finish_scanned;
  logic [DESC_W-1:0] desc_fifo_out;
  /* verilator lint_off UNUSEDSIGNAL */  // credits guarantee room, the checker watches both
  logic desc_fifo_in_ready;
  logic [CREDIT_W-1:0] desc_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CREDIT_W-1:0] credit_used_q;
  logic [CREDIT_W-1:0] credit_used_next;
  logic parser_ready_q;
  logic desc_pop;

  // Capture
  mgd_parser_capture u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_beat_valid(ingress_beat_valid),
      .ingress_data(ingress_data),
      .ingress_keep(ingress_keep),
      .ingress_last(ingress_last),
      .ingress_user(ingress_user),
      .ingress_id(ingress_id),
      .time_ns(time_ns),
      .capture_start(capture_start),
      .capture_valid_s0(walk_valid[0]),
      .capture_state_s0(walk_state[0]),
      .capture_window_s0(walk_window[0])
  );

  // IP header
  mgd_parser_ip u_ip (
      .clk(clk),
      .rst_n(rst_n),
      .walk_valid_s0(walk_valid[0]),
      .walk_state_s0(walk_state[0]),
      .walk_window_s0(walk_window[0]),
      .walk_valid_s1(walk_valid[1]),
      .walk_state_s1(walk_state[1]),
      .walk_window_s1(walk_window[1])
  );

  // IPv6 extension headers
  for (genvar k = 0; k < EXT_STAGES; k++) begin : g_ext
    mgd_parser_ext u_ext (
        .clk(clk),
        .rst_n(rst_n),
        .walk_valid_in(walk_valid[k+1]),
        .walk_state_in(walk_state[k+1]),
        .walk_window_in(walk_window[k+1]),
        .walk_valid_out(walk_valid[k+2]),
        .walk_state_out(walk_state[k+2]),
        .walk_window_out(walk_window[k+2])
    );
  end

  // TCP and UDP
  mgd_parser_l4 u_l4 (
      .clk(clk),
      .rst_n(rst_n),
      .walk_valid_in(walk_valid[EXT_STAGES+1]),
      .walk_state_in(walk_state[EXT_STAGES+1]),
      .walk_window_in(walk_window[EXT_STAGES+1]),
      .walk_valid_out(walk_valid_l4),
      .walk_state_out(walk_state_l4)
  );

  // Descriptor
  assign finish_scanned = !walk_state_l4.mac_error &&
      ((walk_state_l4.pkt_class == CLASS_TCP) || (walk_state_l4.pkt_class == CLASS_UDP));

  always_comb begin
    finish_desc = '0;
    finish_desc.id = walk_state_l4.id;
    finish_desc.port = walk_state_l4.port;
    finish_desc.pkt_class = walk_state_l4.mac_error ? CLASS_MAC_ERROR : walk_state_l4.pkt_class;
    finish_desc.pkt_len = walk_state_l4.frame_len;
    finish_desc.timestamp = walk_state_l4.timestamp;
    if (finish_scanned) begin
      finish_desc.tuple.src_ip = walk_state_l4.src_ip;
      finish_desc.tuple.dst_ip = walk_state_l4.dst_ip;
      finish_desc.tuple.protocol = walk_state_l4.next_header;
      finish_desc.tuple.ipv6 = walk_state_l4.ipv6;
      finish_desc.tuple.src_port = walk_state_l4.src_port;
      finish_desc.tuple.dst_port = walk_state_l4.dst_port;
      finish_desc.payload_offset = PKT_LEN_W'(walk_state_l4.payload_offset);
      finish_desc.payload_len = walk_state_l4.ip_end - PKT_LEN_W'(walk_state_l4.payload_offset);
    end
    if (finish_scanned && (walk_state_l4.pkt_class == CLASS_TCP)) begin
      finish_desc.tcp_seq   = walk_state_l4.tcp_seq;
      finish_desc.tcp_flags = walk_state_l4.tcp_flags;
    end
  end

  mgd_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_valid_l4),
      .in_ready(desc_fifo_in_ready),
      .in_data(finish_desc),
      .out_valid(desc_valid),
      .out_ready(desc_ready),
      .out_data(desc_fifo_out),
      .count(desc_fifo_count)
  );

  assign desc = pkt_desc_t'(desc_fifo_out);
  assign desc_pop = desc_valid && desc_ready;

  // Frame credits, from the first beat to the descriptor pop
  always_comb begin
    credit_used_next = credit_used_q;
    if (capture_start && !desc_pop) begin
      credit_used_next = credit_used_q + 1'b1;
    end else if (desc_pop && !capture_start) begin
      credit_used_next = credit_used_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q  <= '0;
      parser_ready_q <= 1'b0;
    end else begin
      credit_used_q  <= credit_used_next;
      parser_ready_q <= credit_used_next < CREDIT_LIMIT;
    end
  end

  assign parser_ready = parser_ready_q;

endmodule
