// Scan feeder: job queue, cell fetch and the four-position stream window.
//
// We stamp each job with the active epoch as it is taken, then walk its cell
// list in job order, skipping header cells, into an eight-cell queue that runs
// ahead of the scan and on into the following packets, with the reads of
// several packets in flight at once. A packet starts only once its
// first three cells (or all of them) are queued, so from then on the window
// moves four stream positions a cycle until the packet ends, and the next
// packet can follow in the very next cycle. Carried bytes are put in front of
// the payload by overwriting the header bytes just before it. A job that
// continues the flow takes its carry from the slice's own saved carry (the
// last packet scanned with carry-out enabled) instead of its carry-in: the
// tags and byte count are kept here at the job input, the tail bytes at the
// window, and the lanes in the resolver.
module mgd_scan_feeder
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Jobs
    input  logic                               job_valid,
    output logic                               job_ready,
    input  scan_job_t                          job,
    input  logic                               active_epoch,
    input  logic          [   IMAGE_GEN_W-1:0] epoch_image_gen     [EPOCHS],
    output logic                               job_take,
    output logic                               job_take_epoch,
    output logic                               job_pop,
    output logic                               carry_mismatch_pulse,
    // Packet buffer
    output logic                               buffer_read_valid,
    output logic          [        CELL_W-1:0] buffer_read_cell,
    output logic                               buffer_read_urgent,
    input  logic                               buffer_read_ready,
    input  logic                               buffer_data_valid,
    input  logic          [        DATA_W-1:0] buffer_data,
    input  logic          [        CELL_W-1:0] buffer_data_next,
    // Scan start
    input  logic                               scan_start_allow,
    output logic                               scan_start,
    // Window stage
    output scan_meta_t                         window_meta,
    output logic          [WINDOW_BYTES*8-1:0] window_bytes,
    output scan_context_t                      window_context,
    output scan_tail_t                         window_tail
);

  localparam int unsigned CELL_SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(CELL_SLOTS);
  localparam int unsigned SLOT_COUNT_W = $clog2(CELL_SLOTS + 1);
  localparam int unsigned CELL_OFFSET_W = $clog2(CELL_BYTES);
  localparam int unsigned CELL_INDEX_W = PKT_LEN_W - CELL_OFFSET_W;
  localparam int unsigned LOOKAHEAD_W = $clog2(CELL_SLOTS * CELL_BYTES + 1);
  // Three cells hold at least 129 stream bytes whatever the first offset. A
  // read turns urgent below two cells of look-ahead and is then granted within
  // 11 cycles, so more than 12 cycles of data are still queued when it lands.
  localparam int unsigned START_CELLS = 3;
  localparam int unsigned URGENT_BYTES = 2 * CELL_BYTES;
  localparam int unsigned STREAM_W = PKT_LEN_W + 1;

  typedef struct packed {
    logic epoch;
    logic carry_accept;
    logic carry_forward;
    logic carry_mismatch;
    logic [1:0] carry_count;
    logic [IMAGE_GEN_W-1:0] image_gen;
    scan_job_t job;
  } queued_job_t;

  // Everything the scan needs about one packet
  typedef struct packed {
    scan_packet_t packet;
    job_tag_t tag;
    lane_carry_t [LANES-1:0] lanes;
    logic forward;
    logic [1:0] rotate;
    logic [1:0] start_align;
    logic carry_out_en;
    logic [31:0] next_seq;
    logic [1:0] carry_count;
    logic [CARRY_BYTES*8-1:0] carry_bytes;
    logic [STREAM_W-1:0] stream_len;
    logic [CELL_OFFSET_W-1:0] first_offset;
    logic [CELL_INDEX_W:0] stream_cells;
  } scan_desc_t;

  // ---------------------------------------------------------------------------
  // Job queue

  queued_job_t queue_in;
  queued_job_t queue_out;
  logic queue_valid;
  logic queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic [$clog2(JOB_QUEUE_DEPTH + 1)-1:0] queue_count;
  logic [$clog2(DESC_QUEUE_DEPTH+1)-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Saved carry tags, from the last job taken with carry-out enabled
  logic saved_valid_q;
  logic [31:0] saved_next_seq_q;
  logic [IMAGE_GEN_W-1:0] saved_image_gen_q;
  logic [1:0] saved_count_q;

  // The carry tags are checked as the job is taken, which keeps the compare
  // out of the descriptor arithmetic behind the queue.
  logic offer_valid;
  logic [31:0] offer_next_seq;
  logic [IMAGE_GEN_W-1:0] offer_image_gen;
  logic [1:0] offer_count;
  logic [PKT_LEN_W:0] offer_stream_len;

  always_comb begin
    if (job.continue_flow) begin
      offer_valid = saved_valid_q;
      offer_next_seq = saved_next_seq_q;
      offer_image_gen = saved_image_gen_q;
      offer_count = saved_count_q;
    end else begin
      offer_valid = job.carry_in.valid;
      offer_next_seq = job.carry_in.next_seq;
      offer_image_gen = job.carry_in.image_gen;
      offer_count = job.carry_in.byte_count;
    end

    queue_in.epoch = active_epoch;
    queue_in.image_gen = epoch_image_gen[active_epoch];
    queue_in.carry_accept = offer_valid && (offer_next_seq == job.tcp_seq) &&
        (offer_image_gen == epoch_image_gen[active_epoch]);
    queue_in.carry_forward = job.continue_flow && queue_in.carry_accept;
    queue_in.carry_mismatch = offer_valid && !queue_in.carry_accept;
    queue_in.carry_count = queue_in.carry_accept ? offer_count : 2'd0;
    queue_in.job = job;

    offer_stream_len = (PKT_LEN_W + 1)'(job.payload_len) + (PKT_LEN_W + 1)'(queue_in.carry_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_valid_q <= 1'b0;
    end else if (job_take && job.carry_out_en) begin
      saved_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take && job.carry_out_en) begin
      saved_next_seq_q <= job.tcp_seq + 32'(job.payload_len);
      saved_image_gen_q <= epoch_image_gen[active_epoch];
      saved_count_q <= (offer_stream_len >= (PKT_LEN_W + 1)'(CARRY_BYTES)) ? 2'(CARRY_BYTES) :
          offer_stream_len[1:0];
    end
  end

  mgd_fifo #(
      .DEPTH(JOB_QUEUE_DEPTH),
      .WIDTH($bits(queued_job_t))
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid),
      .in_ready (job_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  assign job_take = job_valid && job_ready;
  assign job_take_epoch = active_epoch;
  assign job_pop = queue_pop;

  // ---------------------------------------------------------------------------
  // Descriptor of the job at the queue head

  scan_desc_t take_desc;
  logic take_accept;
  logic [1:0] take_carry_count;
  logic [PKT_LEN_W-1:0] take_stream_start;
  logic [PKT_LEN_W-1:0] take_stream_end;
  logic [1:0] take_start_align;
  logic [CELL_INDEX_W-1:0] take_first_cell;
  logic [CELL_INDEX_W-1:0] take_last_cell;
  logic take_has_cells;

  logic [1:0] saved_start_q;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // the tags were checked at the job input
    scan_job_t j;
    /* verilator lint_on UNUSEDSIGNAL */
    j = queue_out.job;

    take_accept = queue_out.carry_accept && !queue_out.carry_forward;
    take_carry_count = queue_out.carry_count;
    take_start_align = j.tcp_seq[1:0] - take_carry_count;

    // Stream bytes in the packet, the payload and the header bytes the carry overwrites
    take_stream_start = j.payload_offset - PKT_LEN_W'(take_carry_count);
    take_stream_end = j.payload_offset + j.payload_len - 1'b1;
    take_has_cells = (j.payload_len != '0);
    take_first_cell = take_stream_start[PKT_LEN_W-1:CELL_OFFSET_W];
    take_last_cell = take_stream_end[PKT_LEN_W-1:CELL_OFFSET_W];

    take_desc.packet.id = j.id;
    take_desc.packet.protocols = j.protocols;
    take_desc.packet.src_port = j.src_port;
    take_desc.packet.dst_port = j.dst_port;
    take_desc.packet.epoch = queue_out.epoch;
    take_desc.packet.image_gen = queue_out.image_gen;
    take_desc.packet.carry_mismatch = queue_out.carry_mismatch;
    take_desc.packet.payload_len = j.payload_len;
    take_desc.tag = j.tag;
    take_desc.forward = queue_out.carry_forward;
    take_desc.rotate = take_start_align - saved_start_q;
    take_desc.start_align = take_start_align;
    take_desc.carry_out_en = j.carry_out_en;
    take_desc.next_seq = j.tcp_seq + 32'(j.payload_len);
    take_desc.carry_count = take_carry_count;
    take_desc.carry_bytes = j.carry_in.bytes;
    take_desc.stream_len = STREAM_W'(j.payload_len) + STREAM_W'(take_carry_count);
    take_desc.first_offset = take_stream_start[CELL_OFFSET_W-1:0];
    take_desc.stream_cells = take_has_cells ?
        (CELL_INDEX_W + 1)'(take_last_cell - take_first_cell) + 1'b1 : '0;

    // Carried lanes, rotated so lane a gets alignment (start + a) mod 4. The
    // resolver rotates forwarded lanes itself.
    for (int a = 0; a < LANES; a++) begin
      if (take_accept) begin
        take_desc.lanes[a] = j.carry_in.lanes[LANE_W'(take_start_align+LANE_W'(a))];
      end else begin
        take_desc.lanes[a] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell walk

  // The walk takes a job in the same cycle as it queues the read of its first
  // cell, and only waits on a read whose data names the packet's next cell.
  // A packet of one cell (or none) thus leaves the job queue every cycle, and
  // the reads of several packets are in flight at once.
  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_NEXT
  } walk_state_e;

  typedef struct packed {
    logic stream;
    logic link;
    logic [CELL_OFFSET_W:0] bytes;
  } read_tag_t;

  typedef struct packed {
    logic [CELL_W-1:0] address;
    read_tag_t tag;
  } read_request_t;

  walk_state_e walk_state_q;
  logic [CELL_W-1:0] walk_cell_q;
  logic [CELL_INDEX_W-1:0] walk_index_q;
  logic [CELL_INDEX_W-1:0] walk_first_q;
  logic [CELL_INDEX_W-1:0] walk_last_q;
  logic [CELL_OFFSET_W-1:0] walk_first_offset_q;
  logic [CELL_OFFSET_W-1:0] walk_last_offset_q;
  logic walk_credit;
  logic walk_grant;
  logic walk_arrive;
  logic walk_link_arrive;
  logic desc_push;
  logic desc_in_ready;

  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic [SLOT_COUNT_W-1:0] stream_reads_q;
  logic [LOOKAHEAD_W-1:0] lookahead_q;

  // Stream bytes a cell holds, from its place in the packet
  function automatic logic [CELL_OFFSET_W:0] cell_bytes(
      input logic [CELL_INDEX_W-1:0] index, input logic [CELL_INDEX_W-1:0] first,
      input logic [CELL_INDEX_W-1:0] last, input logic [CELL_OFFSET_W-1:0] first_offset,
      input logic [CELL_OFFSET_W-1:0] last_offset);
    logic [CELL_OFFSET_W:0] low;
    logic [CELL_OFFSET_W:0] high;
    low = (index == first) ? (CELL_OFFSET_W + 1)'(first_offset) : '0;
    high = (index == last) ? (CELL_OFFSET_W + 1)'(last_offset) :
        (CELL_OFFSET_W + 1)'(CELL_BYTES - 1);
    return high - low + 1'b1;
  endfunction

  // Read requests, from the job at the queue head or from the walk
  read_request_t request_in;
  read_request_t request_head;
  logic request_push;
  logic request_in_ready;
  logic request_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic [1:0] request_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_stream;
  logic head_take;
  logic next_push;
  logic walk_next;
  logic [CELL_W-1:0] next_cell;
  logic [CELL_INDEX_W-1:0] next_index;
  logic next_stream;

  assign walk_credit = (32'(slot_count_q) + 32'(stream_reads_q)) < CELL_SLOTS;
  assign head_stream = (take_first_cell == '0);
  assign queue_pop = queue_valid && (walk_state_q == WALK_IDLE) && desc_in_ready &&
      (!take_has_cells || (request_in_ready && (!head_stream || walk_credit)));
  assign head_take = queue_pop && take_has_cells;
  assign next_push = walk_next && request_in_ready && (!next_stream || walk_credit);
  assign request_push = head_take || next_push;
  assign desc_push = queue_pop;

  // The next cell's read is queued as its address arrives, or later from the register
  assign walk_next = ((walk_state_q == WALK_WAIT) && walk_link_arrive) ||
      (walk_state_q == WALK_NEXT);
  assign next_cell = (walk_state_q == WALK_WAIT) ? buffer_data_next : walk_cell_q;
  assign next_index = (walk_state_q == WALK_WAIT) ? walk_index_q + 1'b1 : walk_index_q;
  assign next_stream = (next_index >= walk_first_q);

  always_comb begin
    if (walk_state_q == WALK_IDLE) begin
      request_in.address = queue_out.job.id.head;
      request_in.tag.stream = head_stream;
      request_in.tag.link = (take_last_cell != '0);
      request_in.tag.bytes = cell_bytes(
        '0,
        take_first_cell,
        take_last_cell,
        take_stream_start[CELL_OFFSET_W-1:0],
        take_stream_end[CELL_OFFSET_W-1:0]
      );
    end else begin
      request_in.address = next_cell;
      request_in.tag.stream = next_stream;
      request_in.tag.link = (next_index != walk_last_q);
      request_in.tag.bytes = cell_bytes(next_index, walk_first_q, walk_last_q, walk_first_offset_q,
                                        walk_last_offset_q);
    end
  end

  mgd_fifo #(
      .DEPTH(2),
      .WIDTH($bits(read_request_t))
  ) u_request_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_push),
      .in_ready (request_in_ready),
      .in_data  (request_in),
      .out_valid(request_valid),
      .out_ready(buffer_read_ready),
      .out_data (request_head),
      .count    (request_count)
  );

  assign buffer_read_valid = request_valid;
  assign buffer_read_cell = request_head.address;
  assign buffer_read_urgent = buffer_read_valid && (lookahead_q < LOOKAHEAD_W'(URGENT_BYTES));
  assign walk_grant = buffer_read_valid && buffer_read_ready;

  // Tags of the reads in flight, back with the data
  read_tag_t arrive_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // the checker compares it with the buffer's data valid
  logic arrive_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_delay #(
      .DEPTH(BUFFER_READ_LATENCY),
      .WIDTH($bits(read_tag_t))
  ) u_read_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_grant),
      .in_data  (request_head.tag),
      .out_valid(arrive_valid),
      .out_data (arrive_tag)
  );

  assign walk_arrive = buffer_data_valid;
  assign walk_link_arrive = walk_arrive && arrive_tag.link;

  // Start alignment of the saved carry's packet, for the lane rotation
  always_ff @(posedge clk) begin
    if (queue_pop && queue_out.job.carry_out_en) begin
      saved_start_q <= take_start_align;
    end
  end
  assign carry_mismatch_pulse = queue_pop && take_desc.packet.carry_mismatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
    end else begin
      unique case (walk_state_q)
        WALK_IDLE: begin
          if (head_take && request_in.tag.link) begin
            walk_state_q <= WALK_WAIT;
          end
        end
        WALK_WAIT, WALK_NEXT: begin
          if (next_push) begin
            walk_state_q <= request_in.tag.link ? WALK_WAIT : WALK_IDLE;
          end else if (walk_next) begin
            walk_state_q <= WALK_NEXT;
          end
        end
        default: walk_state_q <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      walk_index_q <= '0;
      walk_first_q <= take_first_cell;
      walk_last_q <= take_last_cell;
      walk_first_offset_q <= take_stream_start[CELL_OFFSET_W-1:0];
      walk_last_offset_q <= take_stream_end[CELL_OFFSET_W-1:0];
    end else if ((walk_state_q == WALK_WAIT) && walk_link_arrive) begin
      walk_cell_q  <= buffer_data_next;
      walk_index_q <= next_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Cell queue

  logic [DATA_W-1:0] cell_data_q[CELL_SLOTS];
  logic [SLOT_W-1:0] slot_write_q;
  logic [SLOT_W-1:0] slot_read_q;
  logic [SLOT_W-1:0] slot_next;
  logic cell_push;
  logic [1:0] cell_pop_count;
  logic [2:0] scan_consumed;

  function automatic logic [SLOT_W-1:0] slot_add(input logic [SLOT_W-1:0] slot,
                                                 input logic [1:0] step);
    logic [SLOT_W:0] sum;
    sum = (SLOT_W + 1)'(slot) + (SLOT_W + 1)'(step);
    return (sum >= (SLOT_W + 1)'(CELL_SLOTS)) ? SLOT_W'(sum - (SLOT_W + 1)'(CELL_SLOTS)) :
        SLOT_W'(sum);
  endfunction

  assign cell_push = walk_arrive && arrive_tag.stream;
  assign slot_next = slot_add(slot_read_q, 2'd1);

  always_ff @(posedge clk) begin
    if (cell_push) begin
      cell_data_q[slot_write_q] <= buffer_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_write_q <= '0;
      slot_read_q <= '0;
      slot_count_q <= '0;
      stream_reads_q <= '0;
      lookahead_q <= '0;
    end else begin
      if (cell_push) begin
        slot_write_q <= slot_add(slot_write_q, 2'd1);
      end
      slot_read_q <= slot_add(slot_read_q, cell_pop_count);
      slot_count_q <= slot_count_q + SLOT_COUNT_W'(cell_push) - SLOT_COUNT_W'(cell_pop_count);
      stream_reads_q <= stream_reads_q + SLOT_COUNT_W'(request_push && request_in.tag.stream) -
          SLOT_COUNT_W'(cell_push);
      lookahead_q <= lookahead_q + LOOKAHEAD_W'(cell_push ? arrive_tag.bytes : '0) -
          LOOKAHEAD_W'(scan_consumed);
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor queue between the walk and the scan

  scan_desc_t desc_head;
  logic desc_valid;
  logic desc_pop;

  mgd_engine_queue #(
      .DEPTH(DESC_QUEUE_DEPTH),
      .WIDTH($bits(scan_desc_t))
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (take_desc),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count)
  );

  // ---------------------------------------------------------------------------
  // Scan

  /* verilator lint_off UNUSEDSIGNAL */  // the first offset is only read at the start
  scan_desc_t scan_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic scan_active_q;
  logic [PKT_LEN_W-1:0] scan_position_q;
  logic [STREAM_W-1:0] scan_remaining_q;
  logic [CELL_OFFSET_W-1:0] scan_offset_q;
  logic [CELL_INDEX_W:0] scan_cells_left_q;
  logic [LANES*8-1:0] scan_previous_q;
  logic scan_last;
  logic scan_cross;
  logic [CELL_OFFSET_W:0] scan_offset_step;
  logic [SLOT_COUNT_W-1:0] slot_count_after;
  logic [CELL_INDEX_W:0] start_cells_needed;
  logic start_ready;

  assign scan_last = scan_active_q && (scan_remaining_q <= STREAM_W'(LANES));
  assign scan_offset_step = (CELL_OFFSET_W + 1)'(scan_offset_q) + (CELL_OFFSET_W + 1)'(LANES);
  assign scan_cross = scan_offset_step[CELL_OFFSET_W];

  always_comb begin
    cell_pop_count = 2'd0;
    if (scan_last) begin
      cell_pop_count = scan_cells_left_q[1:0];
    end else if (scan_active_q && scan_cross) begin
      cell_pop_count = 2'd1;
    end
  end

  always_comb begin
    scan_consumed = 3'd0;
    if (scan_active_q && (scan_desc_q.stream_cells != '0)) begin
      scan_consumed = scan_last ? 3'(scan_remaining_q) : 3'(LANES);
    end
  end

  // A packet may start once its first cells are queued, or all of them
  assign slot_count_after = slot_count_q - SLOT_COUNT_W'(cell_pop_count);
  assign start_cells_needed = (desc_head.stream_cells < (CELL_INDEX_W + 1)'(START_CELLS)) ?
      desc_head.stream_cells : (CELL_INDEX_W + 1)'(START_CELLS);
  assign start_ready = desc_valid && scan_start_allow &&
      ((CELL_INDEX_W + 1)'(slot_count_after) >= start_cells_needed);
  assign scan_start = (!scan_active_q || scan_last) && start_ready;
  assign desc_pop = scan_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
    end else if (scan_start) begin
      scan_active_q <= 1'b1;
    end else if (scan_last) begin
      scan_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_start) begin
      scan_desc_q <= desc_head;
      scan_position_q <= '0;
      scan_remaining_q <= desc_head.stream_len;
      scan_offset_q <= desc_head.first_offset;
      scan_cells_left_q <= desc_head.stream_cells;
    end else if (scan_active_q) begin
      scan_position_q <= scan_position_q + PKT_LEN_W'(LANES);
      scan_remaining_q <= scan_remaining_q - STREAM_W'(LANES);
      scan_offset_q <= scan_offset_step[CELL_OFFSET_W-1:0];
      scan_cells_left_q <= scan_cells_left_q - (CELL_INDEX_W + 1)'(cell_pop_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Window

  logic [2*DATA_W-1:0] window_cells;
  logic [2*DATA_W-1:0] window_shifted;
  logic [WINDOW_BYTES*8-1:0] window_next;
  logic [3:0] window_remaining;
  scan_meta_t meta_next;
  scan_tail_t tail_next;

  // Head cell and the one after it
  always_comb begin
    window_cells = '0;
    for (int i = 0; i < CELL_SLOTS; i++) begin
      if (slot_read_q == SLOT_W'(i)) begin
        window_cells[DATA_W-1:0] = cell_data_q[i];
      end
      if (slot_next == SLOT_W'(i)) begin
        window_cells[2*DATA_W-1:DATA_W] = cell_data_q[i];
      end
    end
  end

  assign window_shifted   = window_cells >> {scan_offset_q, 3'b000};
  assign window_remaining = (scan_remaining_q > STREAM_W'(8)) ? 4'd8 : 4'(scan_remaining_q);

  logic [CARRY_BYTES*8-1:0] saved_tail_q;
  logic [CARRY_BYTES*8-1:0] carry_bytes;

  assign carry_bytes = scan_desc_q.forward ? saved_tail_q : scan_desc_q.carry_bytes;

  // Carried bytes first, nothing past the stream end
  always_comb begin
    for (int i = 0; i < WINDOW_BYTES; i++) begin
      if ((scan_position_q == '0) && (i < int'(scan_desc_q.carry_count))) begin
        window_next[i*8+:8] = carry_bytes[i*8+:8];
      end else if (i >= int'(window_remaining)) begin
        window_next[i*8+:8] = 8'h00;
      end else begin
        window_next[i*8+:8] = window_shifted[i*8+:8];
      end
    end
  end

  always_comb begin
    meta_next.valid = scan_active_q;
    meta_next.first = (scan_position_q == '0);
    meta_next.last = scan_last;
    meta_next.keep = scan_desc_q.carry_out_en;
    meta_next.epoch = scan_desc_q.packet.epoch;
    meta_next.position = scan_position_q;
    meta_next.carry_count = scan_desc_q.carry_count;
    meta_next.remaining = window_remaining;
  end

  // Last three stream bytes from this window and the one before it
  always_comb begin
    logic [2*LANES*8-1:0] recent;
    logic [1:0] count;
    logic [3:0] base;
    recent = {window_next[LANES*8-1:0], scan_previous_q};
    count = (scan_desc_q.stream_len >= STREAM_W'(CARRY_BYTES)) ? 2'(CARRY_BYTES) :
        2'(scan_desc_q.stream_len);
    base = 4'(LANES) + window_remaining - 4'(count);
    tail_next.byte_count = count;
    for (int i = 0; i < CARRY_BYTES; i++) begin
      tail_next.bytes[i*8+:8] = 8'h00;
      for (int k = 0; k < 2 * LANES; k++) begin
        if ((i < int'(count)) && (4'(k) == base + 4'(i))) begin
          tail_next.bytes[i*8+:8] = recent[k*8+:8];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_active_q) begin
      scan_previous_q <= window_next[LANES*8-1:0];
    end
    if (scan_last && scan_desc_q.carry_out_en) begin
      saved_tail_q <= tail_next.bytes;
    end
  end

  // Window stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_meta <= '0;
    end else begin
      window_meta <= scan_active_q ? meta_next : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_active_q) begin
      window_bytes <= window_next;
      window_tail  <= tail_next;
    end
    if (scan_active_q && meta_next.first) begin
      window_context.packet <= scan_desc_q.packet;
      window_context.tag <= scan_desc_q.tag;
      window_context.lanes <= scan_desc_q.lanes;
      window_context.forward <= scan_desc_q.forward;
      window_context.rotate <= scan_desc_q.rotate;
      window_context.start_align <= scan_desc_q.start_align;
      window_context.carry_out_en <= scan_desc_q.carry_out_en;
      window_context.next_seq <= scan_desc_q.next_seq;
      // An empty stream still takes one scan cycle
      window_context.len_cycles <= (scan_desc_q.stream_len == '0) ? PKT_LEN_W'(1) :
          PKT_LEN_W'((scan_desc_q.stream_len + STREAM_W'(LANES - 1)) >> LANE_W);
    end
  end

endmodule
