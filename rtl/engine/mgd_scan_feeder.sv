// Scan feeder: job queue, cell fetch and the four-position stream window.
//
// We stamp each job with the active epoch as it is taken, then walk its cell
// list, skipping header cells, into an eight-cell queue that runs ahead of
// the scan and on into the following packets, with up to three packets
// walked at once. A packet starts only once its first three cells (or all of
// them) are queued, so from then on the window moves four stream positions a
// cycle until the packet ends, and the next packet can follow in the very
// next cycle. Carried bytes are put in front of the payload by overwriting
// the header bytes just before it. A job that
// continues the flow takes its carry from the slice's own saved carry (the
// last packet scanned with carry-out enabled) instead of its carry-in: the
// tags and byte count are kept here at the job input, the tail bytes at the
// window, and the lanes in the resolver. Such a packet starts one cycle after
// the last window of the packet that saved the carry, not in that cycle.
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
    output logic                               window_lane_epoch,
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

  // A packet of several cells is walked one link at a time, and a link comes
  // back three cycles after its read is queued. Three walks therefore run at
  // once, ranked by age, so that a run of short frames keeps the read port
  // busy. A packet of one cell needs no walk, and its read is queued in the
  // cycle it leaves the job queue. Stream cells are numbered by tickets in
  // packet order as the jobs are taken, and each cell lands in the slot of
  // its ticket however the reads of the walks interleave.
  //
  // A packet of more than START_CELLS stream cells can start its scan before
  // its last cells are in, and the urgent-read bound only covers its own
  // reads. It is therefore walked alone: it waits for every walk to finish,
  // and no other job with cells leaves the queue until its last read is
  // queued. We pick such packets by payload length alone, which keeps the
  // cell arithmetic off the path to the queue pop. Four stream cells hold at
  // least ALONE_BYTES payload bytes whatever the offset and carry, and a
  // shorter packet walked alone only loses a little lead on its long scan.
  localparam int unsigned WALKERS = 3;
  localparam int unsigned WALKER_W = $clog2(WALKERS);
  localparam int unsigned TICKET_W = CELL_INDEX_W + 5;
  localparam int unsigned ALONE_BYTES = 2 * CELL_BYTES + 2 - CARRY_BYTES;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_NEXT
  } walk_state_e;

  typedef struct packed {
    logic [CELL_INDEX_W-1:0] index;
    logic [CELL_INDEX_W-1:0] first;
    logic [CELL_INDEX_W-1:0] last;
    logic [CELL_OFFSET_W-1:0] first_offset;
    logic [CELL_OFFSET_W-1:0] last_offset;
    logic [TICKET_W-1:0] ticket;
  } walk_packet_t;

  // A read's tier is the rank of the walk that queued it, or the number of
  // busy walks for a head read. The last read of a walk folds the tier above
  // its own into it when it lands.
  typedef struct packed {
    logic stream;
    logic link;
    logic fold;
    logic [WALKER_W-1:0] tier;
    logic [WALKER_W-1:0] walker;
    logic [SLOT_W-1:0] slot;
    logic [CELL_OFFSET_W:0] bytes;
  } read_tag_t;

  typedef struct packed {
    logic [CELL_W-1:0] address;
    read_tag_t tag;
  } read_request_t;

  walk_state_e walk_state_q[WALKERS];
  walk_packet_t walk_packet_q[WALKERS];
  logic [CELL_W-1:0] walk_cell_q[WALKERS];
  logic [WALKERS-1:0][WALKER_W-1:0] walk_rank_q;
  logic [WALKERS-1:0] walk_busy;
  logic [WALKER_W:0] walk_busy_count;
  logic walk_arrive;
  logic walk_grant;
  read_tag_t arrive_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // the checker compares it with the buffer's data valid
  logic arrive_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic desc_push;
  logic desc_in_ready;

  logic [TICKET_W-1:0] next_ticket_q;
  logic [TICKET_W-1:0] read_ticket_q;
  logic [TICKET_W-1:0] read_ticket_next;
  logic [TICKET_W-SLOT_W-1:0] read_row_next_q;
  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic [SLOT_COUNT_W-1:0] stream_reads_q;
  logic [LOOKAHEAD_W-1:0] lookahead_q;
  logic [LOOKAHEAD_W-1:0] lookahead_next;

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

  // A stream read may go out once the slot of its ticket has been scanned,
  // that is while the ticket is less than eight past the cell under the scan.
  // No ticket ever falls behind the scan, so compares of the upper bits with
  // the scan's row and the row after it decide that, and no subtraction sits
  // on the way to the pop.
  function automatic logic ticket_has_slot(input logic [TICKET_W-1:0] ticket,
                                           input logic [TICKET_W-1:0] oldest,
                                           input logic [TICKET_W-SLOT_W-1:0] next_row);
    logic same;
    logic following;
    same = (ticket[TICKET_W-1:SLOT_W] == oldest[TICKET_W-1:SLOT_W]);
    following = (ticket[TICKET_W-1:SLOT_W] == next_row) &&
        (ticket[SLOT_W-1:0] < oldest[SLOT_W-1:0]);
    return same || following;
  endfunction

  // Next read of each walk
  read_request_t walk_request[WALKERS];
  logic walk_link_arrive[WALKERS];
  logic walk_ready[WALKERS];
  logic [WALKERS-1:0] walk_can;
  logic [WALKERS-1:0] walk_push;
  logic [CELL_INDEX_W-1:0] walk_index[WALKERS];
  logic walk_any_push;
  logic request_in_ready;

  always_comb begin
    walk_busy_count = '0;
    for (int w = 0; w < WALKERS; w++) begin
      logic waiting;
      waiting = (walk_state_q[w] == WALK_WAIT);
      walk_busy[w] = (walk_state_q[w] != WALK_IDLE);
      walk_busy_count = walk_busy_count + (WALKER_W + 1)'(walk_busy[w]);
      walk_link_arrive[w] = walk_arrive && arrive_tag.link && (arrive_tag.walker == WALKER_W'(w));
      walk_ready[w] = (waiting && walk_link_arrive[w]) || (walk_state_q[w] == WALK_NEXT);
      walk_index[w] = waiting ? walk_packet_q[w].index + 1'b1 : walk_packet_q[w].index;

      walk_request[w].address = waiting ? buffer_data_next : walk_cell_q[w];
      walk_request[w].tag.stream = (walk_index[w] >= walk_packet_q[w].first);
      walk_request[w].tag.link = (walk_index[w] != walk_packet_q[w].last);
      walk_request[w].tag.fold = !walk_request[w].tag.link;
      walk_request[w].tag.tier = walk_rank_q[w];
      walk_request[w].tag.walker = WALKER_W'(w);
      walk_request[w].tag.slot = walk_packet_q[w].ticket[SLOT_W-1:0];
      walk_request[w].tag.bytes = cell_bytes(
        walk_index[w],
        walk_packet_q[w].first,
        walk_packet_q[w].last,
        walk_packet_q[w].first_offset,
        walk_packet_q[w].last_offset
      );

      walk_can[w] = walk_ready[w] && request_in_ready &&
          (!walk_request[w].tag.stream || ticket_has_slot(walk_packet_q[w].ticket, read_ticket_q,
                                                          read_row_next_q));
    end
  end

  // The oldest walk goes first, because the scan reaches its cells first
  always_comb begin
    for (int w = 0; w < WALKERS; w++) begin
      walk_push[w] = walk_can[w];
      for (int v = 0; v < WALKERS; v++) begin
        if ((v != w) && walk_can[v] && (walk_rank_q[v] < walk_rank_q[w])) begin
          walk_push[w] = 1'b0;
        end
      end
    end
  end

  assign walk_any_push = (walk_push != '0);

  // Read of the head cell, as the job leaves the queue
  read_request_t request_in;
  read_request_t request_head;
  read_request_t walk_chosen;
  logic request_push;
  logic request_valid;
  logic [1:0] request_count;
  logic head_stream;
  logic head_link;
  logic [WALKER_W-1:0] head_walker;
  logic head_has_slot;
  logic head_alone;
  logic head_take;
  logic alone_q;

  assign head_stream = (take_first_cell == '0);
  assign head_link = (take_last_cell != '0);
  assign head_has_slot = !head_stream || ticket_has_slot(
      next_ticket_q, read_ticket_q, read_row_next_q
  );
  assign head_alone = (queue_out.job.payload_len >= PKT_LEN_W'(ALONE_BYTES));

  always_comb begin
    head_walker = '0;
    for (int w = WALKERS - 1; w >= 0; w--) begin
      if (!walk_busy[w]) begin
        head_walker = WALKER_W'(w);
      end
    end
  end

  // A job with cells needs a free walk even when it has one cell, so that the
  // tier of its read stays below the number of walks.
  assign queue_pop = queue_valid && desc_in_ready && (!take_has_cells ||
      ((head_alone ? (walk_busy == '0) : (walk_busy != '1)) && !alone_q && !walk_any_push &&
      request_in_ready && head_has_slot));
  assign head_take = queue_pop && take_has_cells;
  assign request_push = head_take || walk_any_push;
  assign desc_push = queue_pop;

  always_comb begin
    walk_chosen = walk_request[0];
    for (int w = 1; w < WALKERS; w++) begin
      if (walk_push[w]) begin
        walk_chosen = walk_request[w];
      end
    end
  end

  always_comb begin
    if (walk_any_push) begin
      request_in = walk_chosen;
    end else begin
      request_in.address = queue_out.job.id.head;
      request_in.tag.stream = head_stream;
      request_in.tag.link = head_link;
      request_in.tag.fold = 1'b0;
      request_in.tag.tier = WALKER_W'(walk_busy_count);
      request_in.tag.walker = head_walker;
      request_in.tag.slot = next_ticket_q[SLOT_W-1:0];
      request_in.tag.bytes = cell_bytes(
        '0,
        take_first_cell,
        take_last_cell,
        take_stream_start[CELL_OFFSET_W-1:0],
        take_stream_end[CELL_OFFSET_W-1:0]
      );
    end
  end

  mgd_fifo #(
      .DEPTH          (2),
      .WIDTH          ($bits(read_request_t)),
      .OUTPUT_REGISTER(1'b1)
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
  assign walk_grant = buffer_read_valid && buffer_read_ready;

  // The urgent flag leaves a register, set from the next request count and
  // look-ahead so that it changes in the same cycle as before
  logic request_valid_next;
  logic urgent_q;

  assign request_valid_next = (32'(request_count) + 32'(request_push && request_in_ready) -
      32'(walk_grant)) != 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_q <= 1'b0;
    end else begin
      urgent_q <= request_valid_next && (lookahead_next < LOOKAHEAD_W'(URGENT_BYTES));
    end
  end

  assign buffer_read_urgent = urgent_q;

  // Tags of the reads in flight, back with the data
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

  // Start alignment of the saved carry's packet, for the lane rotation. It
  // is reset because the descriptor queue checks every field it takes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_start_q <= '0;
    end else if (queue_pop && queue_out.job.carry_out_en) begin
      saved_start_q <= take_start_align;
    end
  end

  // The pop and the mismatch leave from flops, a cycle after the pop, so the
  // slice's job credit and the statistics take no path through the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_pop <= 1'b0;
      carry_mismatch_pulse <= 1'b0;
    end else begin
      job_pop <= queue_pop;
      carry_mismatch_pulse <= queue_pop && take_desc.packet.carry_mismatch;
    end
  end

  // Walk states and ranks. A new walk ranks below the busy ones, and a walk
  // that queues its last read moves every younger walk up a rank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < WALKERS; w++) begin
        walk_state_q[w] <= WALK_IDLE;
      end
      walk_rank_q <= '0;
      alone_q <= 1'b0;
    end else begin
      if (head_take && head_link && head_alone) begin
        alone_q <= 1'b1;
      end else if (walk_any_push && request_in.tag.fold) begin
        alone_q <= 1'b0;
      end
      for (int w = 0; w < WALKERS; w++) begin
        if (head_take && head_link && (head_walker == WALKER_W'(w))) begin
          walk_state_q[w] <= WALK_WAIT;
          walk_rank_q[w]  <= WALKER_W'(walk_busy_count);
        end else if (walk_push[w]) begin
          walk_state_q[w] <= walk_request[w].tag.link ? WALK_WAIT : WALK_IDLE;
        end else if (walk_ready[w]) begin
          walk_state_q[w] <= WALK_NEXT;
        end
        if (walk_busy[w] && (request_in.tag.fold && walk_any_push) &&
            (walk_rank_q[w] > request_in.tag.tier)) begin
          walk_rank_q[w] <= walk_rank_q[w] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WALKERS; w++) begin
      if (head_take && head_link && (head_walker == WALKER_W'(w))) begin
        walk_packet_q[w].index <= '0;
        walk_packet_q[w].first <= take_first_cell;
        walk_packet_q[w].last <= take_last_cell;
        walk_packet_q[w].first_offset <= take_stream_start[CELL_OFFSET_W-1:0];
        walk_packet_q[w].last_offset <= take_stream_end[CELL_OFFSET_W-1:0];
        walk_packet_q[w].ticket <= next_ticket_q + TICKET_W'(head_stream);
      end else begin
        if ((walk_state_q[w] == WALK_WAIT) && walk_link_arrive[w]) begin
          walk_cell_q[w] <= buffer_data_next;
          walk_packet_q[w].index <= walk_index[w];
        end
        if (walk_push[w] && walk_request[w].tag.stream) begin
          walk_packet_q[w].ticket <= walk_packet_q[w].ticket + 1'b1;
        end
      end
    end
  end

  // Next ticket to hand out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ticket_q <= '0;
    end else if (queue_pop) begin
      next_ticket_q <= next_ticket_q + TICKET_W'(take_desc.stream_cells);
    end
  end

  // ---------------------------------------------------------------------------
  // Cell queue

  // The scan only counts cells that follow on without a gap, tier 0. Cells of
  // higher tiers are held apart until every older read has landed, so the
  // look-ahead that makes a read urgent never counts data beyond a missing
  // cell.
  logic [DATA_W-1:0] cell_data_q[CELL_SLOTS];
  logic [SLOT_COUNT_W-1:0] tier_cells_q[WALKERS-1];
  logic [LOOKAHEAD_W-1:0] tier_bytes_q[WALKERS-1];
  logic [SLOT_COUNT_W-1:0] tier_cells_next[WALKERS];
  logic [LOOKAHEAD_W-1:0] tier_bytes_next[WALKERS];
  logic [SLOT_W-1:0] slot_read;
  logic [SLOT_W-1:0] slot_next;
  logic cell_push;
  logic [1:0] cell_pop_count;
  logic [2:0] scan_consumed;

  // Ticket arithmetic wraps the slots, so their number must be a power of two
  if (CELL_SLOTS != (1 << SLOT_W)) begin : g_slot_check
    $error("mgd_scan_feeder needs a power-of-two number of cell slots");
  end

  assign cell_push = walk_arrive && arrive_tag.stream;
  assign lookahead_next = lookahead_q + tier_bytes_next[0] - LOOKAHEAD_W'(scan_consumed);
  assign slot_read = read_ticket_q[SLOT_W-1:0];
  assign read_ticket_next = read_ticket_q + TICKET_W'(cell_pop_count);
  assign slot_next = slot_read + 1'b1;

  // Tier 0 holds what arrives for the scan in this cycle, the others what is
  // held. A fold merges the tier above into the folding tier and moves the
  // higher ones down.
  always_comb begin
    logic [SLOT_COUNT_W-1:0] cells[WALKERS];
    logic [ LOOKAHEAD_W-1:0] bytes[WALKERS];
    for (int t = 0; t < WALKERS; t++) begin
      cells[t] = '0;
      bytes[t] = '0;
      if (t > 0) begin
        cells[t] = tier_cells_q[t-1];
        bytes[t] = tier_bytes_q[t-1];
      end
      if (cell_push && (arrive_tag.tier == WALKER_W'(t))) begin
        cells[t] = cells[t] + 1'b1;
        bytes[t] = bytes[t] + LOOKAHEAD_W'(arrive_tag.bytes);
      end
    end
    for (int t = 0; t < WALKERS; t++) begin
      tier_cells_next[t] = cells[t];
      tier_bytes_next[t] = bytes[t];
      if (cell_push && arrive_tag.fold && (WALKER_W'(t) >= arrive_tag.tier)) begin
        if (t + 1 < WALKERS) begin
          tier_cells_next[t] = (WALKER_W'(t) == arrive_tag.tier) ? cells[t] + cells[t+1] :
              cells[t+1];
          tier_bytes_next[t] = (WALKER_W'(t) == arrive_tag.tier) ? bytes[t] + bytes[t+1] :
              bytes[t+1];
        end else if (WALKER_W'(t) != arrive_tag.tier) begin
          tier_cells_next[t] = '0;
          tier_bytes_next[t] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_push) begin
      cell_data_q[arrive_tag.slot] <= buffer_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ticket_q <= '0;
      read_row_next_q <= (TICKET_W - SLOT_W)'(1);
      slot_count_q <= '0;
      stream_reads_q <= '0;
      lookahead_q <= '0;
      for (int t = 0; t < WALKERS - 1; t++) begin
        tier_cells_q[t] <= '0;
        tier_bytes_q[t] <= '0;
      end
    end else begin
      read_ticket_q <= read_ticket_next;
      read_row_next_q <= read_ticket_next[TICKET_W-1:SLOT_W] + 1'b1;
      slot_count_q <= slot_count_q + tier_cells_next[0] - SLOT_COUNT_W'(cell_pop_count);
      stream_reads_q <= stream_reads_q + SLOT_COUNT_W'(request_push && request_in.tag.stream) -
          SLOT_COUNT_W'(cell_push);
      lookahead_q <= lookahead_next;
      for (int t = 0; t < WALKERS - 1; t++) begin
        tier_cells_q[t] <= tier_cells_next[t+1];
        tier_bytes_q[t] <= tier_bytes_next[t+1];
      end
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
  logic scan_forward_q;
  logic scan_keep_q;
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
  logic start_handover;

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

  // A forwarded packet may not start in the slot of the last window of a
  // packet that keeps its carry. The lanes hand their end states over through
  // the saved carry registers, so the whole packet, its pair keys included,
  // starts one cycle later and finds the states and chunks in place.
  assign start_handover = scan_last && scan_keep_q && desc_head.forward;
  assign scan_start = (!scan_active_q || scan_last) && start_ready && !start_handover;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_forward_q <= 1'b0;
      scan_keep_q <= 1'b0;
    end else if (scan_start) begin
      scan_forward_q <= desc_head.forward;
      scan_keep_q <= desc_head.carry_out_en;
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
      if (slot_read == SLOT_W'(i)) begin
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

  assign carry_bytes = scan_forward_q ? saved_tail_q : scan_desc_q.carry_bytes;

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
    meta_next.keep = scan_keep_q;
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
    if (scan_last && scan_keep_q) begin
      saved_tail_q <= tail_next.bytes;
    end
  end

  // Window stage registers
  logic window_forward_q;
  logic window_keep_q;
  scan_packet_t context_packet_q;
  job_tag_t context_tag_q;
  lane_carry_t [LANES-1:0] context_lanes_q;
  logic [1:0] context_rotate_q;
  logic [1:0] context_start_align_q;
  logic [31:0] context_next_seq_q;
  logic [PKT_LEN_W-1:0] context_len_cycles_q;

  // The lanes take the epoch from a register of their own, which holds
  // between packets. The epoch of window_meta then drives the port alone, and
  // the seed selects of every lookup stay off the output.
  always_ff @(posedge clk) begin
    if (scan_active_q) begin
      window_lane_epoch <= meta_next.epoch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_meta <= '0;
      window_forward_q <= 1'b0;
      window_keep_q <= 1'b0;
    end else begin
      window_meta <= scan_active_q ? meta_next : '0;
      if (scan_active_q && meta_next.first) begin
        window_forward_q <= scan_forward_q;
        window_keep_q <= scan_keep_q;
      end
    end
  end

  always_comb begin
    window_context.packet = context_packet_q;
    window_context.tag = context_tag_q;
    window_context.lanes = context_lanes_q;
    window_context.forward = window_forward_q;
    window_context.rotate = context_rotate_q;
    window_context.start_align = context_start_align_q;
    window_context.carry_out_en = window_keep_q;
    window_context.next_seq = context_next_seq_q;
    window_context.len_cycles = context_len_cycles_q;
  end

  always_ff @(posedge clk) begin
    if (scan_active_q) begin
      window_bytes <= window_next;
      window_tail  <= tail_next;
    end
    if (scan_active_q && meta_next.first) begin
      context_packet_q <= scan_desc_q.packet;
      context_tag_q <= scan_desc_q.tag;
      context_lanes_q <= scan_desc_q.lanes;
      context_rotate_q <= scan_desc_q.rotate;
      context_start_align_q <= scan_desc_q.start_align;
      context_next_seq_q <= scan_desc_q.next_seq;
      // An empty stream still takes one scan cycle
      context_len_cycles_q <= (scan_desc_q.stream_len == '0) ? PKT_LEN_W'(1) :
          PKT_LEN_W'((scan_desc_q.stream_len + STREAM_W'(LANES - 1)) >> LANE_W);
    end
  end

endmodule
