// Packet records of the chain resolver: everything but its four lanes.
//
// Delay lines carry each packet's records beside its windows to the stage
// that reads them: carried chunk IDs to the detect stage, carried states to
// the issue stage, and the packet fields and carry tags to the event stage.
// A packet that continues its flow tells the lanes to start from their saved
// carries, which each lane picks by the packet's rotation. The lanes'
// carries after a packet's last step wait until its last events leave and
// go back to stream alignment for the carry-out.
module mgd_chain_records
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Window stage
    input  scan_meta_t                                  window_meta,
    input  scan_context_t                               window_context,
    input  scan_tail_t                                  window_tail,
    // Stage meta and the job's start carries to the lanes
    output scan_meta_t                                  meta_detect,
    output scan_meta_t                                  meta_issue,
    output scan_meta_t                                  meta_result,
    output scan_meta_t                                  meta_list,
    output scan_meta_t                                  meta_event,
    output logic          [LANES-1:0]                   start_chunk_valid,
    output logic          [LANES-1:0][CHUNK_ADDR_W-1:0] start_chunk,
    output logic                                        start_forward_detect,
    output logic          [   LANE_W-1:0]               start_rotate_detect,
    output logic          [LANES-1:0]                   start_state_valid,
    output logic          [LANES-1:0][     STATE_W-1:0] start_state,
    output logic                                        start_forward_issue,
    output logic          [   LANE_W-1:0]               start_rotate_issue,
    // Lane carries after the last step
    input  lane_carry_t   [LANES-1:0]                   carry_lanes,
    // Packet and carry-out
    output logic                                        scan_valid,
    output logic                                        scan_first,
    output logic                                        scan_last,
    output scan_packet_t                                scan_packet,
    output logic                                        carry_valid,
    output pkt_id_t                                     carry_id,
    output job_tag_t                                    carry_tag,
    output carry_t                                      carry,
    output logic                                        scan_done_pulse,
    output logic          [     15:0]                   scan_overhead
);

  localparam int unsigned EVENT_STAGES = DETECT_STAGES + CHAIN_STAGES + STEP_STAGES + LOOKUP_STAGES +
      LIST_LATENCY;

  typedef struct packed {
    logic forward;
    logic [1:0] rotate;
    lane_carry_t [LANES-1:0] lanes;
  } lanes_entry_t;

  typedef struct packed {
    logic forward;
    logic [1:0] rotate;
    logic [LANES-1:0] valid;
    logic [LANES-1:0][STATE_W-1:0] states;
  } states_entry_t;

  typedef struct packed {
    scan_packet_t packet;
    job_tag_t tag;
    logic [1:0] start_align;
    logic carry_out_en;
    logic [31:0] next_seq;
    logic [15:0] due_cycle;
  } packet_entry_t;

  // ---------------------------------------------------------------------------
  // Stage meta

  function automatic scan_meta_t qualify(input logic valid, input scan_meta_t meta);
    scan_meta_t result;
    result = meta;
    result.valid = valid;
    return result;
  endfunction

  logic detect_valid;
  scan_meta_t detect_data;
  logic issue_valid;
  scan_meta_t issue_data;
  logic result_valid;
  scan_meta_t result_data;
  logic list_valid;
  scan_meta_t list_data;
  logic event_valid;
  scan_meta_t event_data;

  mgd_engine_delay #(
      .DEPTH(DETECT_STAGES),
      .WIDTH($bits(scan_meta_t))
  ) u_meta_detect (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (window_meta.valid),
      .in_data  (window_meta),
      .out_valid(detect_valid),
      .out_data (detect_data)
  );

  mgd_engine_delay #(
      .DEPTH(CHAIN_STAGES),
      .WIDTH($bits(scan_meta_t))
  ) u_meta_issue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_detect.valid),
      .in_data  (meta_detect),
      .out_valid(issue_valid),
      .out_data (issue_data)
  );

  mgd_engine_delay #(
      .DEPTH(STEP_STAGES),
      .WIDTH($bits(scan_meta_t))
  ) u_meta_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_issue.valid),
      .in_data  (meta_issue),
      .out_valid(result_valid),
      .out_data (result_data)
  );

  mgd_engine_delay #(
      .DEPTH(LOOKUP_STAGES),
      .WIDTH($bits(scan_meta_t))
  ) u_meta_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_result.valid),
      .in_data  (meta_result),
      .out_valid(list_valid),
      .out_data (list_data)
  );

  mgd_engine_delay #(
      .DEPTH(LIST_LATENCY),
      .WIDTH($bits(scan_meta_t))
  ) u_meta_event (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_list.valid),
      .in_data  (meta_list),
      .out_valid(event_valid),
      .out_data (event_data)
  );

  assign meta_detect = qualify(detect_valid, detect_data);
  assign meta_issue  = qualify(issue_valid, issue_data);
  assign meta_result = qualify(result_valid, result_data);
  assign meta_list   = qualify(list_valid, list_data);
  assign meta_event  = qualify(event_valid, event_data);

  // ---------------------------------------------------------------------------
  // Packet records

  logic window_first;
  logic window_last;
  logic detect_first;
  /* verilator lint_off UNUSEDSIGNAL */  // the checker times the states line by it
  logic issue_first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic result_last;
  logic event_first;
  logic event_last;

  assign window_first = window_meta.valid && window_meta.first;
  assign window_last  = window_meta.valid && window_meta.last;
  assign detect_first = meta_detect.valid && meta_detect.first;
  assign issue_first  = meta_issue.valid && meta_issue.first;
  assign result_last  = meta_result.valid && meta_result.last;
  assign event_first  = meta_event.valid && meta_event.first;
  assign event_last   = meta_event.valid && meta_event.last;

  // Each record rides a delay line of exactly the stages between the window
  // that writes it and the stage that reads it, beside the packet's own
  // windows. A line holds as many packets as the pipeline does, and lines
  // over 4,096 bits sit in a RAM.
  /* verilator lint_off UNUSEDSIGNAL */  // record arrivals are read by the bound checker
  logic lanes_out_valid;
  logic states_out_valid;
  logic packet_out_valid;
  logic tail_out_valid;
  logic carry_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  lanes_entry_t lanes_in;
  lanes_entry_t lanes_head;

  assign lanes_in.forward = window_context.forward;
  assign lanes_in.rotate  = window_context.rotate;
  assign lanes_in.lanes   = window_context.lanes;

  mgd_engine_delay #(
      .DEPTH(DETECT_STAGES),
      .WIDTH($bits(lanes_entry_t))
  ) u_lanes_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (window_first),
      .in_data  (lanes_in),
      .out_valid(lanes_out_valid),
      .out_data (lanes_head)
  );

  states_entry_t states_in;
  states_entry_t states_head;

  always_comb begin
    states_in.forward = lanes_head.forward;
    states_in.rotate  = lanes_head.rotate;
    for (int a = 0; a < LANES; a++) begin
      states_in.valid[a]  = lanes_head.lanes[a].state_valid;
      states_in.states[a] = lanes_head.lanes[a].state;
    end
  end

  mgd_engine_delay #(
      .DEPTH(CHAIN_STAGES),
      .WIDTH($bits(states_entry_t))
  ) u_states_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (detect_first),
      .in_data  (states_in),
      .out_valid(states_out_valid),
      .out_data (states_head)
  );

  // Scan cycles are timed by a count that only advances while a packet is
  // between its first window and its last event stage. That is exact for the
  // packet's own span, and it follows the slice's own traffic, so synthesis
  // cannot merge the counts of different slices as it did a free-running one.
  logic [15:0] busy_cycle_q;
  logic [INFLIGHT_W-1:0] packets_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_q <= '0;
    end else begin
      packets_q <= packets_q + INFLIGHT_W'(window_first) - INFLIGHT_W'(event_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycle_q <= '0;
    end else if (window_first || (packets_q != '0)) begin
      busy_cycle_q <= busy_cycle_q + 1'b1;
    end
  end

  packet_entry_t packet_in;
  packet_entry_t packet_arrive;
  packet_entry_t packet_hold_q;
  packet_entry_t packet_head;

  assign packet_in.packet = window_context.packet;
  assign packet_in.tag = window_context.tag;
  assign packet_in.start_align = window_context.start_align;
  assign packet_in.carry_out_en = window_context.carry_out_en;
  assign packet_in.next_seq = window_context.next_seq;
  assign packet_in.due_cycle = busy_cycle_q + 16'(window_context.len_cycles) - 16'd2;

  mgd_engine_delay #(
      .DEPTH(EVENT_STAGES),
      .WIDTH($bits(packet_entry_t))
  ) u_packet_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (window_first),
      .in_data  (packet_in),
      .out_valid(packet_out_valid),
      .out_data (packet_arrive)
  );

  // Only one packet is at the event stage at a time
  always_ff @(posedge clk) begin
    if (event_first) begin
      packet_hold_q <= packet_arrive;
    end
  end

  assign packet_head = event_first ? packet_arrive : packet_hold_q;

  scan_tail_t tail_head;

  mgd_engine_delay #(
      .DEPTH(EVENT_STAGES),
      .WIDTH($bits(scan_tail_t))
  ) u_tail_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (window_last),
      .in_data  (window_tail),
      .out_valid(tail_out_valid),
      .out_data (tail_head)
  );

  // ---------------------------------------------------------------------------
  // Lane carries

  lane_carry_t [LANES-1:0] carry_lanes_head;

  // Job's start carry of each lane, straight from the lines
  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      start_chunk_valid[a] = lanes_head.lanes[a].last_chunk_valid;
      start_chunk[a] = lanes_head.lanes[a].last_chunk;
      start_state_valid[a] = states_head.valid[a];
      start_state[a] = states_head.states[a];
    end
  end

  assign start_forward_detect = lanes_head.forward;
  assign start_rotate_detect  = LANE_W'(lanes_head.rotate);
  assign start_forward_issue  = states_head.forward;
  assign start_rotate_issue   = LANE_W'(states_head.rotate);

  // Lane carries after the last step, until the packet's last events
  mgd_engine_delay #(
      .DEPTH(LOOKUP_STAGES + LIST_LATENCY),
      .WIDTH($bits(carry_lanes))
  ) u_carry_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_last),
      .in_data  (carry_lanes),
      .out_valid(carry_out_valid),
      .out_data (carry_lanes_head)
  );

  // ---------------------------------------------------------------------------
  // Event stage outputs

  scan_packet_t scan_packet_q;
  logic carry_valid_q;
  logic carry_held_q;
  logic [IMAGE_GEN_W-1:0] carry_image_gen_q;
  logic [31:0] carry_next_seq_q;
  // The lane carries are held inverted. The library's flops have only an
  // inverted output, which then drives the port without an inverter, and
  // the resolver's deep clock tree leaves little of the output budget.
  lane_carry_t [LANES-1:0] carry_lanes_n_q;
  logic [CARRY_COUNT_W-1:0] carry_byte_count_q;
  logic [CARRY_BYTES*8-1:0] carry_bytes_q;
  pkt_id_t carry_id_q;
  job_tag_t carry_tag_q;
  logic done_q;
  logic [15:0] overhead_q;
  logic event_valid_q;
  logic event_first_q;

  always_ff @(posedge clk) begin
    if (event_first) begin
      scan_packet_q <= packet_head.packet;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_first_q <= 1'b0;
      carry_valid_q <= 1'b0;
      carry_held_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (event_last) begin
        carry_held_q <= 1'b1;
      end
      event_valid_q <= meta_event.valid;
      event_first_q <= event_first;
      carry_valid_q <= event_last && packet_head.carry_out_en;
      done_q <= event_last;
    end
  end

  // Carry-out lanes go back to stream alignment. Scan cycles run from the
  // first window to the last event stage, and the overhead is what they take
  // beyond the packet's window cycles.
  always_ff @(posedge clk) begin
    if (event_last) begin
      carry_id_q <= packet_head.packet.id;
      carry_tag_q <= packet_head.tag;
      carry_image_gen_q <= packet_head.packet.image_gen;
      carry_next_seq_q <= packet_head.next_seq;
      for (int k = 0; k < LANES; k++) begin
        carry_lanes_n_q[k] <= ~carry_lanes_head[LANE_W'(k)-packet_head.start_align];
      end
      carry_byte_count_q <= tail_head.byte_count;
      carry_bytes_q <= tail_head.bytes;
      overhead_q <= busy_cycle_q - packet_head.due_cycle;
    end
  end

  assign scan_valid = event_valid_q;
  assign scan_first = event_first_q;
  assign scan_last = done_q;
  assign scan_packet = scan_packet_q;
  assign carry_valid = carry_valid_q;
  assign carry_id = carry_id_q;
  assign carry_tag = carry_tag_q;
  always_comb begin
    carry.image_gen = carry_image_gen_q;
    carry.next_seq = carry_next_seq_q;
    carry.lanes = ~carry_lanes_n_q;
    carry.byte_count = carry_byte_count_q;
    carry.bytes = carry_bytes_q;
    carry.valid = carry_held_q;
  end
  assign scan_done_pulse = done_q;
  assign scan_overhead   = overhead_q;

endmodule
