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

  function automatic logic ranges_overlap(input logic [31:0] a_start, input logic [31:0] a_length,
                                          input logic [31:0] b_start, input logic [31:0] b_length);
    logic [31:0] a_minus_b;
    logic [31:0] b_minus_a;
    a_minus_b = a_start - b_start;
    b_minus_a = b_start - a_start;
    return (a_length != 0) && (b_length != 0) && ((a_minus_b < b_length) || (b_minus_a < a_length));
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

  // Completions: table read, range read, decision
  logic completion_take;
  logic completion_1_q;
  flow_completion_t completion_1_q_data;
  logic completion_2_q;
  flow_completion_t completion_2_q_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the packet generation was checked one stage earlier
  packet_entry_t packet_2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tracked_2_q;
  logic range_forward_q;
  flow_range_t range_last_q;

  assign completion_take = completion_valid && completion_ready;
  assign table_read[1] = completion_take;
  assign table_read_index[1] = completion.id.head;
  assign range_read = completion_1_q && table_data[1].tracked &&
      table_data[1].pkt_gen == completion_1_q_data.id.gen;
  assign range_read_entry = entry_of(table_data[1].record[FLOW_SET_W-1:0], table_data[1].way);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_1_q <= 1'b0;
      completion_2_q <= 1'b0;
      range_forward_q <= 1'b0;
      tracked_2_q <= 1'b0;
    end else begin
      completion_1_q <= completion_take;
      completion_2_q <= completion_1_q;
      range_forward_q <= set_range && set_entry == range_read_entry;
      tracked_2_q <= range_read;
    end
  end

  always_ff @(posedge clk) begin
    completion_1_q_data <= completion;
    completion_2_q_data <= completion_1_q_data;
    packet_2_q <= table_data[1];
    range_last_q <= set_range_data;
  end

  flow_range_t range_now;
  logic stale;
  logic live;
  logic verdict_drop;
  logic overlap;

  assign completion_entry = entry_of(packet_2_q.record[FLOW_SET_W-1:0], packet_2_q.way);
  // A range set by the completion ahead is forwarded, with the entry compare
  // made a stage early against the range read
  assign range_now = range_forward_q ? range_last_q : range_read_data;
  assign stale = tracked_2_q && completion_generation != packet_2_q.generation;
  assign live = completion_2_q && tracked_2_q && !stale;
  assign verdict_drop = completion_2_q_data.action == ACTION_DROP ||
      completion_2_q_data.action == ACTION_DROP_FLOW;
  assign overlap = packet_2_q.tcp && completion_range_valid && ranges_overlap(
      packet_2_q.seq, 32'(packet_2_q.length), range_now.start, 32'(range_now.length)
  );
  assign set_entry = completion_entry;
  assign set_drop_flow = live && !completion_2_q_data.dropped &&
      completion_2_q_data.action == ACTION_DROP_FLOW;
  assign set_range = live && !completion_2_q_data.dropped && verdict_drop && packet_2_q.tcp &&
      packet_2_q.length != 0;
  assign set_range_data = '{start: packet_2_q.seq, length: packet_2_q.length};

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
      result_drop_flow_q <= live && completion_drop_flow;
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
  assign side_range_write = completion_2_q;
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

  // Counters
  always_comb begin
    count_pulse = '0;
    count_pulse[CNT_DROP_FLOW] = live && completion_drop_flow &&
        !completion_2_q_data.dropped && !verdict_drop;
    count_pulse[CNT_TCP_DROPPED_RESEND] = live && overlap && !completion_drop_flow &&
        !completion_2_q_data.dropped && !verdict_drop;
    count_pulse[CNT_FLOW_STALE_GEN] = completion_2_q && stale;
  end

endmodule
