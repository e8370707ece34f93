// Egress: streams released packets out of the packet buffer
//
// A walker follows each packet's cell chain through the buffer's link lookup,
// one cell per cycle, and a reader requests those cells from the buffer as
// its bank arbiter grants them. Reads are issued only against free room in
// the output queue, so backpressure on the stream never loses read data. The
// packet is freed by its head cell once its last beat has left.
module mgd_egress
  import mgd_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // jobs from release
    input  logic                          egress_job_valid,
    output logic                          egress_job_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the buffer frees by head cell, the generation is not needed
    input  pkt_id_t                       egress_job_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [ PKT_LEN_W-1:0] egress_job_len,
    input  egress_user_t                  egress_job_user,
    // packet buffer
    output logic                          egress_link_valid,
    output logic         [    CELL_W-1:0] egress_link_cell,
    input  logic         [    CELL_W-1:0] egress_link_next,
    output logic                          egress_read_valid,
    output logic         [    CELL_W-1:0] egress_read_cell,
    input  logic                          egress_read_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // fixed read latency, matched against the read tags by the checker
    input  logic                          egress_data_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [    DATA_W-1:0] egress_data,
    output logic                          egress_free_valid,
    input  logic                          egress_free_ready,
    output logic         [    CELL_W-1:0] egress_free_head,
    // stream out
    output logic                          egress_tvalid,
    input  logic                          egress_tready,
    output logic         [    DATA_W-1:0] egress_tdata,
    output logic         [BEAT_BYTES-1:0] egress_tkeep,
    output logic                          egress_tlast,
    output egress_user_t                  egress_tuser,
    output logic                          count_sent_valid,
    output logic         [    PORT_W-1:0] count_sent_port
);

  localparam int unsigned CELL_COUNT_W = $clog2(MAX_PKT_CELLS + 1);
  localparam int unsigned TAIL_W = $clog2(BEAT_BYTES);
  localparam int unsigned CELL_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_QUEUE_DEPTH = 4;
  localparam int unsigned PACKET_QUEUE_DEPTH = 8;
  localparam int unsigned CELL_COUNT_Q_W = $clog2(CELL_QUEUE_DEPTH + 1);
  localparam int unsigned BEAT_COUNT_Q_W = $clog2(BEAT_QUEUE_DEPTH + 1);
  localparam int unsigned PACKET_COUNT_Q_W = $clog2(PACKET_QUEUE_DEPTH + 1);
  localparam logic [CELL_COUNT_W-1:0] MAX_CELLS = CELL_COUNT_W'(MAX_PKT_CELLS);

  // Cell to read, with what its beat needs
  typedef struct packed {
    egress_user_t user;
    logic [TAIL_W-1:0] tail_bytes;
    logic last;
    logic [CELL_W-1:0] address;
  } cell_job_t;

  typedef struct packed {
    egress_user_t user;
    logic last;
    logic [BEAT_BYTES-1:0] keep;
    logic [DATA_W-1:0] data;
  } beat_t;

  // Walker
  logic walk_active_q;
  logic walk_from_link_q;
  logic [CELL_W-1:0] walk_cell_q;
  logic [CELL_COUNT_W-1:0] walk_left_q;
  logic [TAIL_W-1:0] walk_tail_q;
  egress_user_t walk_user_q;
  logic [CELL_W-1:0] walk_cell;
  logic walk_push;
  logic walk_done;
  logic [CELL_COUNT_W:0] job_cells_full;
  logic [CELL_COUNT_W-1:0] job_cells;
  logic job_accept;

  // Cell queue and reader
  cell_job_t cell_in;
  cell_job_t cell_out;
  logic cell_in_ready;
  logic cell_out_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed
  logic [CELL_COUNT_Q_W-1:0] cell_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_credit;
  logic read_fire;
  logic [BEAT_COUNT_Q_W+1:0] read_claimed;
  logic [1:0] tag_valid_q;
  cell_job_t tag_q[2];

  // Beat queue
  beat_t beat_in;
  beat_t beat_out;
  /* verilator lint_off UNUSEDSIGNAL */  // reads are issued against queue room, checked by the checker
  logic beat_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BEAT_COUNT_Q_W-1:0] beat_count;
  logic beat_fire;

  // Packets awaiting their free
  logic packet_in_ready;
  logic packet_out_valid;
  logic [CELL_W-1:0] packet_out_head;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed
  logic [PACKET_COUNT_Q_W-1:0] packet_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PACKET_COUNT_Q_W-1:0] sent_pending_q;
  logic free_fire;

  // Job intake
  assign job_cells_full = (CELL_COUNT_W + 1)'((egress_job_len + PKT_LEN_W'(BEAT_BYTES - 1))
                                              >> TAIL_W);
  assign job_cells = (job_cells_full > (CELL_COUNT_W + 1)'(MAX_CELLS)) ? MAX_CELLS
      : (job_cells_full == '0) ? CELL_COUNT_W'(1) : job_cells_full[CELL_COUNT_W-1:0];
  assign walk_done = walk_push && (walk_left_q <= CELL_COUNT_W'(1));
  assign egress_job_ready = packet_in_ready && (!walk_active_q || walk_done);
  assign job_accept = egress_job_valid && egress_job_ready;

  // Chain walk
  assign walk_cell = walk_from_link_q ? egress_link_next : walk_cell_q;
  assign walk_push = walk_active_q && cell_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_from_link_q <= 1'b0;
      walk_left_q <= '0;
    end else begin
      if (job_accept) begin
        walk_active_q <= 1'b1;
        walk_from_link_q <= 1'b0;
        walk_left_q <= job_cells;
      end else if (walk_done) begin
        walk_active_q <= 1'b0;
        walk_from_link_q <= 1'b0;
      end else if (walk_push) begin
        walk_from_link_q <= 1'b1;
        walk_left_q <= walk_left_q - 1'b1;
      end else begin
        walk_from_link_q <= 1'b0;
      end
    end
  end

  // The link lookup answers only in the cycle after it, so a stalled walker
  // keeps the answer.
  always_ff @(posedge clk) begin
    if (job_accept) begin
      walk_cell_q <= egress_job_id.head;
      walk_tail_q <= TAIL_W'(egress_job_len);
      walk_user_q <= egress_job_user;
    end else if (walk_from_link_q) begin
      walk_cell_q <= egress_link_next;
    end
  end

  assign egress_link_valid = walk_push && !walk_done;
  assign egress_link_cell = walk_cell;

  assign cell_in.address = walk_cell;
  assign cell_in.last = (walk_left_q <= CELL_COUNT_W'(1));
  assign cell_in.tail_bytes = walk_tail_q;
  assign cell_in.user = walk_user_q;

  mgd_fifo #(
      .DEPTH(CELL_QUEUE_DEPTH),
      .WIDTH($bits(cell_job_t))
  ) u_cell_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_push),
      .in_ready(cell_in_ready),
      .in_data(cell_in),
      .out_valid(cell_out_valid),
      .out_ready(read_fire),
      .out_data(cell_out),
      .count(cell_count)
  );

  // Reads against room in the beat queue
  assign read_claimed = (BEAT_COUNT_Q_W + 2)'(beat_count) + (BEAT_COUNT_Q_W + 2)'(tag_valid_q[0])
      + (BEAT_COUNT_Q_W + 2)'(tag_valid_q[1]);
  assign read_credit = read_claimed < (BEAT_COUNT_Q_W + 2)'(BEAT_QUEUE_DEPTH);
  assign egress_read_valid = cell_out_valid && read_credit;
  assign egress_read_cell = cell_out.address;
  assign read_fire = egress_read_valid && egress_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      tag_q[0] <= '0;
      tag_q[1] <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[0], read_fire};
      if (read_fire) begin
        tag_q[0] <= cell_out;
      end
      if (tag_valid_q[0]) begin
        tag_q[1] <= tag_q[0];
      end
    end
  end

  // Beats
  assign beat_in.data = egress_data;
  assign beat_in.last = tag_q[1].last;
  assign beat_in.user = tag_q[1].user;
  assign beat_in.keep = (tag_q[1].last && (tag_q[1].tail_bytes != '0))
      ? ~({BEAT_BYTES{1'b1}} << tag_q[1].tail_bytes) : {BEAT_BYTES{1'b1}};

  mgd_fifo #(
      .DEPTH(BEAT_QUEUE_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tag_valid_q[1]),
      .in_ready(beat_in_ready),
      .in_data(beat_in),
      .out_valid(egress_tvalid),
      .out_ready(egress_tready),
      .out_data(beat_out),
      .count(beat_count)
  );

  assign egress_tdata = beat_out.data;
  assign egress_tkeep = beat_out.keep;
  // The beat queue's storage has no reset, so the last flag is gated with
  // valid to keep it known while the queue is empty.
  assign egress_tlast = egress_tvalid && beat_out.last;
  assign egress_tuser = beat_out.user;
  assign beat_fire = egress_tvalid && egress_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_sent_valid <= 1'b0;
    end else begin
      count_sent_valid <= beat_fire && beat_out.last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && beat_out.last) begin
      count_sent_port <= beat_out.user.port;
    end
  end

  // Frees, in packet order once the last beat has left
  mgd_fifo #(
      .DEPTH(PACKET_QUEUE_DEPTH),
      .WIDTH(CELL_W)
  ) u_packet_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_accept),
      .in_ready(packet_in_ready),
      .in_data(egress_job_id.head),
      .out_valid(packet_out_valid),
      .out_ready(free_fire),
      .out_data(packet_out_head),
      .count(packet_count)
  );

  assign egress_free_valid = packet_out_valid && (sent_pending_q != '0);
  assign egress_free_head = packet_out_head;
  assign free_fire = egress_free_valid && egress_free_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_pending_q <= '0;
    end else if ((beat_fire && beat_out.last) != free_fire) begin
      sent_pending_q <= free_fire ? sent_pending_q - 1'b1 : sent_pending_q + 1'b1;
    end
  end

endmodule
