// Formal environment of the flow tracker's side path
module side_formal
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic clk,
    input logic carry_read_valid,
    input flow_handle_t carry_read_flow,
    input pkt_id_t carry_read_id,
    input logic [SLICES-1:0] carry_write_valid,
    input pkt_id_t carry_write_id[SLICES],
    input job_tag_t carry_write_tag[SLICES],
    input carry_t carry_write_in[SLICES],
    input logic completion_valid,
    input flow_completion_t completion,
    input logic notice_valid,
    input pkt_id_t notice_id,
    input logic packet_write,
    input logic [CELL_W-1:0] packet_write_index,
    input packet_entry_t packet_write_data,
    input logic completion_drop_flow,
    input logic completion_range_valid,
    input logic [FLOW_GEN_W-1:0] completion_generation,
    input flow_range_t range_read_data,
    input logic carry_lookup_hit,
    input logic [ENTRY_W-1:0] carry_lookup_entry,
    input carry_t carry_read_data,
    input logic carry_read_ok
);

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic carry_read_ready;
  logic carry_resp_valid;
  pkt_id_t carry_resp_id;
  carry_t carry_resp;
  logic carry_ack_valid;
  pkt_id_t carry_ack_id;
  job_tag_t carry_ack_tag;
  flow_handle_t carry_ack_flow;
  logic [SLICES-1:0] carry_overrun;
  logic completion_ready;
  logic result_valid;
  flow_result_t result;
  logic notice_dec;
  logic [ENTRY_W-1:0] notice_entry;
  pkt_id_t notice_dec_id;
  logic [ENTRY_W-1:0] completion_entry;
  logic range_read;
  logic [ENTRY_W-1:0] range_read_entry;
  logic set_drop_flow;
  logic set_range;
  logic [ENTRY_W-1:0] set_entry;
  flow_range_t set_range_data;
  logic [FLOW_RECORD_W-1:0] carry_lookup_record;
  logic carry_read;
  logic [ENTRY_W-1:0] carry_read_entry;
  logic carry_write;
  logic side_carry_write;
  logic side_carry_read;
  logic side_range_read;
  logic side_range_write;
  logic [ENTRY_W-1:0] carry_write_entry;
  carry_t carry_write_data;
  logic [COUNTERS-1:0] count_pulse;

  mgd_flow_side u_side (
      .rst_n(rst_n),
      .clk(clk),
      .carry_read_valid(carry_read_valid),
      .carry_read_flow(carry_read_flow),
      .carry_read_id(carry_read_id),
      .carry_write_valid(carry_write_valid),
      .carry_write_id(carry_write_id),
      .carry_write_tag(carry_write_tag),
      .carry_write_in(carry_write_in),
      .completion_valid(completion_valid),
      .completion(completion),
      .notice_valid(notice_valid),
      .notice_id(notice_id),
      .packet_write(packet_write),
      .packet_write_index(packet_write_index),
      .packet_write_data(packet_write_data),
      .completion_drop_flow(completion_drop_flow),
      .completion_range_valid(completion_range_valid),
      .completion_generation(completion_generation),
      .range_read_data(range_read_data),
      .carry_lookup_hit(carry_lookup_hit),
      .carry_lookup_entry(carry_lookup_entry),
      .carry_read_data(carry_read_data),
      .carry_read_ok(carry_read_ok),
      .carry_read_ready(carry_read_ready),
      .carry_resp_valid(carry_resp_valid),
      .carry_resp_id(carry_resp_id),
      .carry_resp(carry_resp),
      .carry_ack_valid(carry_ack_valid),
      .carry_ack_id(carry_ack_id),
      .carry_ack_tag(carry_ack_tag),
      .carry_ack_flow(carry_ack_flow),
      .carry_overrun(carry_overrun),
      .completion_ready(completion_ready),
      .result_valid(result_valid),
      .result(result),
      .notice_dec(notice_dec),
      .notice_entry(notice_entry),
      .notice_dec_id(notice_dec_id),
      .completion_entry(completion_entry),
      .range_read(range_read),
      .range_read_entry(range_read_entry),
      .set_drop_flow(set_drop_flow),
      .set_range(set_range),
      .set_entry(set_entry),
      .set_range_data(set_range_data),
      .carry_lookup_record(carry_lookup_record),
      .carry_read(carry_read),
      .carry_read_entry(carry_read_entry),
      .carry_write(carry_write),
      .side_carry_write(side_carry_write),
      .side_carry_read(side_carry_read),
      .side_range_read(side_range_read),
      .side_range_write(side_range_write),
      .carry_write_entry(carry_write_entry),
      .carry_write_data(carry_write_data),
      .count_pulse(count_pulse)
  );

  // Slices: no write in the first cycle after reset, SLICES + 1 cycles
  // between two writes of one slice, and packet IDs unique among the
  // writes not yet acknowledged
  localparam int unsigned ACK_WAIT_MAX = SLICES + 2;
  localparam int unsigned GAP_W = $clog2(SLICES + 2);

  logic open_q;
  logic [SLICES-1:0] waiting_q;
  pkt_id_t waiting_id_q[SLICES];
  logic [3:0] age_q[SLICES];
  logic [GAP_W-1:0] gap_q[SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= 1'b1;
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic acked;

    assign acked = carry_ack_valid && waiting_q[slice] && carry_ack_id == waiting_id_q[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[slice] <= 1'b0;
        age_q[slice] <= '0;
        gap_q[slice] <= '0;
      end else begin
        if (carry_write_valid[slice]) begin
          waiting_q[slice] <= 1'b1;
          age_q[slice] <= '0;
          gap_q[slice] <= GAP_W'(SLICES);
        end else begin
          if (acked) waiting_q[slice] <= 1'b0;
          if (waiting_q[slice] && !acked && age_q[slice] != '1) age_q[slice] <= age_q[slice] + 1'b1;
          if (gap_q[slice] != '0) gap_q[slice] <= gap_q[slice] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (carry_write_valid[slice]) waiting_id_q[slice] <= carry_write_id[slice];
    end

    always_comb begin
      if (carry_write_valid[slice]) begin
        assume (open_q && gap_q[slice] == '0);
        for (int other = 0; other < SLICES; other++) begin
          if (other != slice) begin
            assume (!(waiting_q[other] && waiting_id_q[other] == carry_write_id[slice]));
            assume (!(carry_write_valid[other] && carry_write_id[other] == carry_write_id[slice]));
          end
        end
      end
    end

`ifndef MGD_FORMAL_RANGE
    // A carry write is acknowledged within ACK_WAIT_MAX cycles
    always_ff @(posedge clk) begin
      if (rst_n) a_carry_ack_bound : assert (!waiting_q[slice] || 32'(age_q[slice]) < ACK_WAIT_MAX);
    end
`endif
  end

`ifdef MGD_FORMAL_RANGE
  // Dropped-range rule at the completion's decision, with the range read
  // left free, so the overlap and the new range hold for any range
  function automatic logic earlier(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return difference[31];
  endfunction

  logic decide;
  logic [31:0] seq;
  logic [31:0] seq_stop;
  logic [PKT_LEN_W-1:0] length;
  flow_range_t range_now;
  logic range_valid;
  logic expected_overlap;
  flow_range_t hull;
  flow_range_t expected_range;
  flow_range_t next_range;
  logic [31:0] hull_span;

  assign decide = u_side.completion_2_q && u_side.tracked_2_q;
  assign seq = u_side.packet_2_q.seq;
  assign length = u_side.packet_2_q.length;
  assign seq_stop = seq + 32'(length);
  assign range_now = u_side.range_now;
  assign range_valid = u_side.range_valid_now;
  assign expected_overlap = u_side.packet_2_q.tcp && range_valid && length != 0 &&
      ((seq - range_now.start) < (range_now.stop - range_now.start) ||
       (range_now.start - seq) < 32'(length));
  assign hull.start = earlier(seq, range_now.start) ? seq : range_now.start;
  assign hull.stop = earlier(range_now.stop, seq_stop) ? seq_stop : range_now.stop;
  assign hull_span = hull.stop - hull.start;
  assign expected_range = (!range_valid || hull_span[31]) ? '{start: seq, stop: seq_stop} : hull;
  assign next_range.start = u_side.next_keep_start ? range_now.start : seq;
  assign next_range.stop = u_side.next_keep_stop ? range_now.stop : seq_stop;

  always_ff @(posedge clk) begin
    if (rst_n && decide) a_range_overlap : assert (u_side.overlap == expected_overlap);
    if (rst_n && decide && u_side.next_range) begin
      a_range_hull : assert (next_range == expected_range);
    end
  end
`endif

endmodule
