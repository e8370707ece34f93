// Side path of the flow tracker: carry reads, carry writes, completions and
// release notices. Each has its own short pipeline and its own copy of the
// packet table, which maps a packet ID to its cache entry, so none of them
// waits for a lookup or for one another.
module mgd_flow_side
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Carry read
    input  logic                                 carry_read_valid,
    output logic                                 carry_read_ready,
    input  flow_handle_t                         carry_read_flow,
    input  pkt_id_t                              carry_read_id,
    output logic                                 carry_resp_valid,
    output pkt_id_t                              carry_resp_id,
    output carry_t                               carry_resp,
    // Carry writes
    input  logic             [       SLICES-1:0] carry_write_valid,
    input  pkt_id_t                              carry_write_id        [SLICES],
    input  job_tag_t                             carry_write_tag       [SLICES],
    input  carry_t                               carry_write_in        [SLICES],
    output logic                                 carry_ack_valid,
    output pkt_id_t                              carry_ack_id,
    output job_tag_t                             carry_ack_tag,
    output flow_handle_t                         carry_ack_flow,
    output logic             [       SLICES-1:0] carry_overrun,
    // Completions
    input  logic                                 completion_valid,
    output logic                                 completion_ready,
    input  flow_completion_t                     completion,
    output logic                                 result_valid,
    output flow_result_t                         result,
    // Release notices
    input  logic                                 notice_valid,
    input  pkt_id_t                              notice_id,
    // Packet table writes from C1
    input  logic                                 packet_write,
    input  logic             [       CELL_W-1:0] packet_write_index,
    input  packet_entry_t                        packet_write_data,
    // Cache side ports
    output logic                                 notice_dec,
    output logic             [      ENTRY_W-1:0] notice_entry,
    output pkt_id_t                              notice_dec_id,
    output logic             [      ENTRY_W-1:0] completion_entry,
    input  logic                                 completion_drop_flow,
    input  logic                                 completion_range_valid,
    input  logic             [   FLOW_GEN_W-1:0] completion_generation,
    output logic                                 range_read,
    output logic             [      ENTRY_W-1:0] range_read_entry,
    input  flow_range_t                          range_read_data,
    output logic                                 set_drop_flow,
    output logic                                 set_range,
    output logic             [      ENTRY_W-1:0] set_entry,
    output flow_range_t                          set_range_data,
    output logic             [FLOW_RECORD_W-1:0] carry_lookup_record,
    input  logic                                 carry_lookup_hit,
    input  logic             [      ENTRY_W-1:0] carry_lookup_entry,
    output logic                                 carry_read,
    output logic             [      ENTRY_W-1:0] carry_read_entry,
    input  carry_t                               carry_read_data,
    input  logic                                 carry_read_ok,
    output logic                                 carry_write,
    output logic                                 side_carry_write,
    output logic                                 side_carry_read,
    output logic                                 side_range_read,
    output logic                                 side_range_write,
    output logic             [      ENTRY_W-1:0] carry_write_entry,
    output carry_t                               carry_write_data,
    // Counter pulses
    output logic             [     COUNTERS-1:0] count_pulse
);

  localparam int unsigned PACKET_W = $bits(packet_entry_t);

  function automatic logic [ENTRY_W-1:0] entry_of(input logic [FLOW_SET_W-1:0] set,
                                                  input logic [1:0] way);
    return {set, way};
  endfunction

  // Bit 31 of a - b. The borrow into bit 31 is taken from 8-bit compares
  // side by side, because a ripple through 31 bits after the range read
  // leaves no room for the selects behind it.
  function automatic logic difference_sign(input logic [31:0] a, input logic [31:0] b);
    logic borrow;
    logic [7:0] a_group;
    logic [7:0] b_group;
    borrow = 1'b0;
    for (int group = 0; group < 4; group++) begin
      a_group = (group == 3) ? {1'b0, a[30:24]} : a[group*8+:8];
      b_group = (group == 3) ? {1'b0, b[30:24]} : b[group*8+:8];
      borrow = (a_group < b_group) || (a_group == b_group && borrow);
    end
    return a[31] ^ b[31] ^ borrow;
  endfunction

  // Ports open one cycle after reset
  logic open_q;
  logic read_take;
  logic request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign carry_read_ready = open_q;
  assign completion_ready = open_q;

  // Packet table copies: notice, completion, carry write
  logic [2:0] table_read;
  logic [CELL_W-1:0] table_read_index[3];
  logic [PACKET_W-1:0] table_read_raw[3];
  packet_entry_t table_data[3];

  for (genvar copy = 0; copy < 3; copy++) begin : g_table
    mgd_ram_1r1w #(
        .DEPTH(CELLS),
        .WIDTH(PACKET_W)
    ) u_table (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (table_read[copy]),
        .read_addr (table_read_index[copy]),
        .read_data (table_read_raw[copy]),
        .write_en  (packet_write),
        .write_addr(packet_write_index),
        .write_data(packet_write_data)
    );
    assign table_data[copy] = packet_entry_t'(table_read_raw[copy]);
  end

  // Release notices
  logic notice_1_q;
  pkt_id_t notice_1_id_q;

  assign table_read[0] = notice_valid && open_q;
  assign table_read_index[0] = notice_id.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_1_q <= 1'b0;
    end else begin
      notice_1_q <= table_read[0];
    end
  end

  always_ff @(posedge clk) begin
    notice_1_id_q <= notice_id;
  end

  assign notice_dec = notice_1_q && table_data[0].tracked &&
      table_data[0].pkt_gen == notice_1_id_q.gen;
  assign notice_entry = entry_of(table_data[0].record[FLOW_SET_W-1:0], table_data[0].way);
  assign notice_dec_id = notice_1_id_q;

  // Completions: table read, range read, decision, then the flag and range
  // writes from registers a cycle later
  logic completion_take;
  logic completion_1_q;
  flow_completion_t completion_1_q_data;
  logic completion_2_q;
  flow_completion_t completion_2_q_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the packet generation was checked one stage earlier
  packet_entry_t packet_2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tracked_2_q;
  logic [32:0] packet_stop_2_q;
  logic drop_flow_near_q;
  logic range_near_q;
  logic range_far_q;
  flow_range_t range_far_q_data;
  logic write_q;
  logic write_drop_flow_q;
  logic write_range_q;
  logic [ENTRY_W-1:0] write_entry_q;
  logic write_keep_start_q;
  logic write_keep_stop_q;
  logic [31:0] write_seq_q;
  logic [31:0] write_seq_stop_q;
  flow_range_t write_old_q;
  flow_range_t write_range;
  logic next_drop_flow;
  logic next_range;
  logic next_keep_start;
  logic next_keep_stop;
  logic [31:0] seq;
  logic [31:0] seq_stop;
  flow_range_t range_now;

  assign completion_take = completion_valid && completion_ready;
  assign table_read[1] = completion_take;
  assign table_read_index[1] = completion.id.head;
  assign range_read = completion_1_q && table_data[1].tracked &&
      table_data[1].pkt_gen == completion_1_q_data.id.gen;
  assign range_read_entry = entry_of(table_data[1].record[FLOW_SET_W-1:0], table_data[1].way);

  // The completion ahead writes in the cycle this one decides, so its flags
  // and range are forwarded here. The write a cycle before that reaches the
  // entry flags in time, but its range misses the array read, so the range
  // is forwarded from it too. Entries are compared a stage early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_1_q <= 1'b0;
      completion_2_q <= 1'b0;
      tracked_2_q <= 1'b0;
      drop_flow_near_q <= 1'b0;
      range_near_q <= 1'b0;
      range_far_q <= 1'b0;
      write_q <= 1'b0;
      write_drop_flow_q <= 1'b0;
      write_range_q <= 1'b0;
    end else begin
      completion_1_q <= completion_take;
      completion_2_q <= completion_1_q;
      tracked_2_q <= range_read;
      drop_flow_near_q <= next_drop_flow && completion_entry == range_read_entry;
      range_near_q <= next_range && completion_entry == range_read_entry;
      range_far_q <= write_range_q && write_entry_q == range_read_entry;
      write_q <= completion_2_q;
      write_drop_flow_q <= next_drop_flow;
      write_range_q <= next_range;
    end
  end

  always_ff @(posedge clk) begin
    completion_1_q_data <= completion;
    completion_2_q_data <= completion_1_q_data;
    packet_2_q <= table_data[1];
    packet_stop_2_q <= {1'b0, table_data[1].seq} + 33'(table_data[1].length);
    range_far_q_data <= write_range;
    write_entry_q <= completion_entry;
    write_keep_start_q <= next_keep_start;
    write_keep_stop_q <= next_keep_stop;
    write_seq_q <= seq;
    write_seq_stop_q <= seq_stop;
    write_old_q <= range_now;
  end

  logic drop_flow_now;
  logic range_valid_now;
  logic stale;
  logic live;
  logic verdict_drop;
  logic overlap;

  assign completion_entry = entry_of(packet_2_q.record[FLOW_SET_W-1:0], packet_2_q.way);
  assign range_now = range_near_q ? write_range :
      (range_far_q ? range_far_q_data : range_read_data);
  assign drop_flow_now = completion_drop_flow || drop_flow_near_q;
  assign range_valid_now = completion_range_valid || range_near_q;
  assign stale = tracked_2_q && completion_generation != packet_2_q.generation;
  assign live = completion_2_q && tracked_2_q && !stale;
  assign verdict_drop = completion_2_q_data.action == ACTION_DROP ||
      completion_2_q_data.action == ACTION_DROP_FLOW;

  // Packet [seq, seq_stop) against the range [start, stop). The range comes
  // late from the array, so every compare and difference below is taken
  // straight from it and the results are only selected afterwards. A chain of
  // two 32-bit operations after the read does not fit the cycle.
  logic seq_below_start;
  logic stop_below_start;
  logic seq_below_stop;
  logic start_below_seq;
  logic start_below_seq_stop;
  logic start_wrapped_below_seq_stop;
  logic seq_earlier;
  logic stop_earlier;
  logic range_wide;
  logic start_to_seq_stop_wide;
  logic seq_to_stop_wide;
  logic seq_inside;
  logic start_inside;
  logic hull_wide;

  assign seq = packet_2_q.seq;
  assign seq_stop = packet_stop_2_q[31:0];

  // Overlap compares
  assign seq_below_start = seq < range_now.start;
  assign stop_below_start = range_now.stop < range_now.start;
  assign seq_below_stop = seq < range_now.stop;
  assign start_below_seq = range_now.start < seq;
  assign start_below_seq_stop = {1'b0, range_now.start} < packet_stop_2_q;
  assign start_wrapped_below_seq_stop = {1'b1, range_now.start} < packet_stop_2_q;

  // (seq - start) < (stop - start), both modulo 2^32, from the wrap of each
  // difference: with equal wraps it is seq < stop, otherwise it holds when
  // only the range wraps
  assign seq_inside = (seq_below_start == stop_below_start) ? seq_below_stop : stop_below_start;
  // (start - seq) modulo 2^32 < length, as start (plus 2^32 when it wraps)
  // below the 33-bit packet end
  assign start_inside = start_below_seq ? start_wrapped_below_seq_stop : start_below_seq_stop;
  assign overlap = packet_2_q.tcp && range_valid_now && packet_2_q.length != 0 &&
      (seq_inside || start_inside);

  // Hull of the range and the packet, and whether it spans 2^31 bytes. The
  // width of each possible hull is found beside the first compares and the
  // choice is written as logic, not as a case, so that synthesis does not
  // share one compare between the cases and chain it behind the others.
  assign seq_earlier = difference_sign(seq, range_now.start);
  assign stop_earlier = difference_sign(range_now.stop, seq_stop);
  assign range_wide = difference_sign(range_now.stop, range_now.start);
  assign start_to_seq_stop_wide = difference_sign(seq_stop, range_now.start);
  assign seq_to_stop_wide = difference_sign(range_now.stop, seq);
  assign hull_wide = (!seq_earlier && !stop_earlier && range_wide) ||
      (!seq_earlier && stop_earlier && start_to_seq_stop_wide) ||
      (seq_earlier && !stop_earlier && seq_to_stop_wide);

  assign next_drop_flow = live && !completion_2_q_data.dropped &&
      completion_2_q_data.action == ACTION_DROP_FLOW;
  assign next_range = live && !completion_2_q_data.dropped && verdict_drop && packet_2_q.tcp &&
      packet_2_q.length != 0;

  // A hull of 2^31 bytes or more is given up for the packet's own range.
  // Only the choice of each end is registered here and the new range is
  // put together after the register, because the select would otherwise
  // fan out to 64 flops at the end of the compares.
  assign next_keep_start = range_valid_now && !hull_wide && !seq_earlier;
  assign next_keep_stop = range_valid_now && !hull_wide && !stop_earlier;
  assign write_range.start = write_keep_start_q ? write_old_q.start : write_seq_q;
  assign write_range.stop = write_keep_stop_q ? write_old_q.stop : write_seq_stop_q;

  assign set_drop_flow = write_drop_flow_q;
  assign set_range = write_range_q;
  assign set_entry = write_entry_q;
  assign set_range_data = write_range;

  logic result_valid_q;
  logic result_drop_flow_q;
  logic result_drop_range_q;
  pkt_id_t result_id_q;
  logic [FLOW_TAG_W-1:0] result_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_drop_flow_q <= 1'b0;
      result_drop_range_q <= 1'b0;
    end else begin
      result_valid_q <= completion_2_q;
      result_drop_flow_q <= live && drop_flow_now;
      result_drop_range_q <= live && overlap;
    end
  end

  always_ff @(posedge clk) begin
    result_id_q <= completion_2_q_data.id;
    result_tag_q <= completion_2_q_data.tag;
  end

  assign result_valid = result_valid_q;

  assign result = '{
          id: result_id_q,
          tag: result_tag_q,
          drop_flow: result_drop_flow_q,
          drop_range: result_drop_range_q
      };

  // Carry writes: one holding register per slice, round robin
  // Sized to a power of two so that the pick can not index past the end
  localparam int unsigned HOLDS = 1 << SLICE_W;

  logic [HOLDS-1:0] hold_valid_q;
  pkt_id_t hold_id_q[SLICES];
  job_tag_t hold_tag_q[SLICES];
  carry_t hold_carry_q[SLICES];
  logic [SLICE_W-1:0] turn_q;
  logic hold_any;
  logic [SLICE_W-1:0] hold_pick;
  pkt_id_t pick_id;
  job_tag_t pick_tag;
  carry_t pick_carry;

  always_comb begin
    hold_any  = 1'b0;
    hold_pick = '0;
    for (int step = SLICES - 1; step >= 0; step--) begin
      logic [SLICE_W:0] slice;
      slice = (SLICE_W + 1)'(turn_q) + (SLICE_W + 1)'(step);
      if (slice >= (SLICE_W + 1)'(SLICES)) begin
        slice = slice - (SLICE_W + 1)'(SLICES);
      end
      if (hold_valid_q[slice[SLICE_W-1:0]]) begin
        hold_any  = 1'b1;
        hold_pick = slice[SLICE_W-1:0];
      end
    end
  end

  // Picked hold, selected over the slices only
  always_comb begin
    pick_id = hold_id_q[0];
    pick_tag = hold_tag_q[0];
    pick_carry = hold_carry_q[0];
    for (int slice = 1; slice < SLICES; slice++) begin
      if (hold_pick == SLICE_W'(slice)) begin
        pick_id = hold_id_q[slice];
        pick_tag = hold_tag_q[slice];
        pick_carry = hold_carry_q[slice];
      end
    end
  end

  assign carry_overrun = carry_write_valid & hold_valid_q[SLICES-1:0];
  assign table_read[2] = hold_any && open_q;
  assign table_read_index[2] = pick_id.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      turn_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (carry_write_valid[slice] && open_q) begin
          hold_valid_q[slice] <= 1'b1;
        end else if (table_read[2] && hold_pick == SLICE_W'(slice)) begin
          hold_valid_q[slice] <= 1'b0;
        end
      end
      if (table_read[2]) begin
        turn_q <= (hold_pick == SLICE_W'(SLICES - 1)) ? '0 : hold_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (carry_write_valid[slice]) begin
        hold_id_q[slice] <= carry_write_id[slice];
        hold_tag_q[slice] <= carry_write_tag[slice];
        hold_carry_q[slice] <= carry_write_in[slice];
      end
    end
  end

  logic write_1_q;
  pkt_id_t write_1_id_q;
  job_tag_t write_1_tag_q;
  carry_t write_1_carry_q;
  logic ack_q;
  pkt_id_t ack_id_q;
  job_tag_t ack_tag_q;
  flow_handle_t ack_flow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_1_q <= 1'b0;
      ack_q <= 1'b0;
    end else begin
      write_1_q <= table_read[2];
      ack_q <= write_1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (table_read[2]) begin
      write_1_id_q <= pick_id;
      write_1_tag_q <= pick_tag;
      write_1_carry_q <= pick_carry;
    end
    ack_id_q   <= write_1_id_q;
    ack_tag_q  <= write_1_tag_q;
    ack_flow_q <= table_data[2].record;
  end

  assign carry_write = write_1_q && table_data[2].tracked &&
      table_data[2].pkt_gen == write_1_id_q.gen;
  assign carry_write_entry = entry_of(table_data[2].record[FLOW_SET_W-1:0], table_data[2].way);
  assign carry_write_data = write_1_carry_q;
  assign carry_ack_valid = ack_q;

  // Array ports the side path may use this cycle, from registers and the
  // request, so the cache stage's choice does not wait for table reads
  assign side_carry_write = write_1_q;
  assign side_carry_read = request_q;
  assign side_range_read = completion_1_q;
  assign side_range_write = write_q;
  assign carry_ack_id = ack_id_q;
  assign carry_ack_tag = ack_tag_q;
  assign carry_ack_flow = ack_flow_q;

  // Carry reads: the request is registered before the tag compare
  flow_handle_t request_flow_q;
  pkt_id_t request_id_q;
  logic read_1_q;
  pkt_id_t read_1_id_q;
  logic read_1_ok_q;
  logic [ENTRY_W-1:0] read_1_entry_q;
  logic write_last_valid_q;
  logic [ENTRY_W-1:0] write_last_entry_q;
  carry_t write_last_q;
  logic resp_valid_q;
  pkt_id_t resp_id_q;
  carry_t resp_q;
  carry_t read_now;

  assign read_take = carry_read_valid && carry_read_ready;
  assign carry_lookup_record = request_flow_q;
  assign carry_read = request_q && carry_lookup_hit;
  assign carry_read_entry = carry_lookup_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
      read_1_q <= 1'b0;
      resp_valid_q <= 1'b0;
      write_last_valid_q <= 1'b0;
      read_1_ok_q <= 1'b0;
    end else begin
      request_q <= read_take;
      read_1_q <= request_q;
      resp_valid_q <= read_1_q;
      write_last_valid_q <= carry_write;
      read_1_ok_q <= carry_read && (carry_read_ok ||
          (carry_write && carry_write_entry == carry_lookup_entry));
    end
  end

  always_ff @(posedge clk) begin
    request_flow_q <= carry_read_flow;
    request_id_q <= carry_read_id;
    read_1_id_q <= request_id_q;
    read_1_entry_q <= carry_lookup_entry;
    write_last_entry_q <= carry_write_entry;
    write_last_q <= carry_write_data;
    resp_id_q <= read_1_id_q;
    resp_q <= read_now;
  end

  always_comb begin
    read_now = (write_last_valid_q && write_last_entry_q == read_1_entry_q) ?
        write_last_q : carry_read_data;
    if (!read_1_ok_q) begin
      read_now = '0;
    end
  end

  assign carry_resp_valid = resp_valid_q;
  assign carry_resp_id = resp_id_q;
  assign carry_resp = resp_q;

  // Counters, a cycle after the decision
  logic count_drop_flow_q;
  logic count_dropped_resend_q;
  logic count_stale_gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_drop_flow_q <= 1'b0;
      count_dropped_resend_q <= 1'b0;
      count_stale_gen_q <= 1'b0;
    end else begin
      count_drop_flow_q <= live && drop_flow_now && !completion_2_q_data.dropped && !verdict_drop;
      count_dropped_resend_q <= live && overlap && !drop_flow_now &&
          !completion_2_q_data.dropped && !verdict_drop;
      count_stale_gen_q <= completion_2_q && stale;
    end
  end

  always_comb begin
    count_pulse = '0;
    count_pulse[CNT_DROP_FLOW] = count_drop_flow_q;
    count_pulse[CNT_TCP_DROPPED_RESEND] = count_dropped_resend_q;
    count_pulse[CNT_FLOW_STALE_GEN] = count_stale_gen_q;
  end

endmodule
