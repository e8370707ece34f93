// Packet parser: classes each frame from its first 256 bytes and issues one
// descriptor after the last beat
//
// The first four beats of a frame are written once into a window slot, and
// after the last beat the frame walks three stages (IP and two IPv6
// extension headers, two more extension headers, then TCP or UDP and the
// descriptor) that read the slot by offset. desc_valid rises five cycles
// after the last beat. parser_ready counts every frame from its first beat
// until its descriptor is popped, drops while eight are outstanding so the
// eight-entry descriptor FIFO never overflows, and drops for the cycle after
// each first beat so frame starts are at least two cycles apart. In the block
// the FIFO drains into the flow tracker's queue, which has room for every
// packet the buffer holds, so the credit never runs out there and a slow
// tracker does not close ingress.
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
  localparam int unsigned WALK_STAGES = 3;
  localparam logic [CREDIT_W-1:0] CREDIT_LIMIT = CREDIT_W'(DESC_DEPTH);

  logic capture_start;
  windows_t windows;
  frame_infos_t frames;
  logic walk_valid[WALK_STAGES];
  parse_state_t walk_state[WALK_STAGES];
  logic [31:0] walk_word;
  parse_state_t ext2_state;
  parse_state_t ext3_state;
  logic [OFFSET_W-1:0] ext3_offset;
  /* verilator lint_off UNUSEDSIGNAL */  // the L4 stage starts from the registered offset
  logic [OFFSET_W-1:0] ext4_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] ext2_word;
  logic [31:0] ext3_word;

  logic finish_valid;
  pkt_desc_t finish_desc;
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
      .capture_windows(windows),
      .capture_frames(frames)
  );

  // IP header and the first two extension headers
  mgd_parser_ip u_ip (
      .clk(clk),
      .rst_n(rst_n),
      .walk_valid_s0(walk_valid[0]),
      .walk_state_s0(walk_state[0]),
      .walk_windows(windows),
      .walk_valid_s1(walk_valid[1]),
      .walk_state_s1(walk_state[1]),
      .walk_word_s1(walk_word)
  );

  // Third and fourth extension headers
  assign ext2_word = walk_word;

  mgd_parser_ext u_ext2 (
      .walk_state_in(walk_state[1]),
      .header_offset(walk_state[1].offset),
      .header_word(ext2_word),
      .walk_state_out(ext2_state),
      .next_offset(ext3_offset)
  );

  assign ext3_word = slot_word(windows, walk_state[1].slot, ext3_offset);

  mgd_parser_ext u_ext3 (
      .walk_state_in(ext2_state),
      .header_offset(ext3_offset),
      .header_word(ext3_word),
      .walk_state_out(ext3_state),
      .next_offset(ext4_offset)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid[2] <= 1'b0;
      walk_state[2] <= '0;
    end else begin
      walk_valid[2] <= walk_valid[1];
      if (walk_valid[1]) begin
        walk_state[2] <= ext3_state;
      end
    end
  end

  // TCP and UDP, and the descriptor
  mgd_parser_l4 u_l4 (
      .clk(clk),
      .rst_n(rst_n),
      .walk_valid_in(walk_valid[2]),
      .walk_state_in(walk_state[2]),
      .walk_windows(windows),
      .walk_frames(frames),
      .finish_valid(finish_valid),
      .finish_desc(finish_desc)
  );

  // Descriptor queue
  mgd_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W),
      .OUTPUT_REGISTER(1'b1)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish_valid),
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
      parser_ready_q <= (credit_used_next < CREDIT_LIMIT) && !capture_start;
    end
  end

  assign parser_ready = parser_ready_q;

endmodule
