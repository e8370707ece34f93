// Bound checker of mgd_flow_side: the dropped-range rule at completion
module mgd_flow_side_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 decide,
    input logic                 tcp,
    input logic [         31:0] seq,
    input logic [PKT_LEN_W-1:0] length,
    input logic                 range_valid,
    input flow_range_t          range_now,
    input logic                 overlap,
    input logic                 add_range,
    input logic                 keep_start,
    input logic                 keep_stop
);

  function automatic logic earlier(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return difference[31];
  endfunction

  logic [31:0] seq_stop;
  logic expected_overlap;
  flow_range_t hull;
  flow_range_t expected_range;
  flow_range_t next_range;
  logic [31:0] hull_span;

  assign seq_stop = seq + 32'(length);
  assign expected_overlap = tcp && range_valid && length != 0 &&
      ((seq - range_now.start) < (range_now.stop - range_now.start) ||
       (range_now.start - seq) < 32'(length));
  assign hull.start = earlier(seq, range_now.start) ? seq : range_now.start;
  assign hull.stop = earlier(range_now.stop, seq_stop) ? seq_stop : range_now.stop;
  assign hull_span = hull.stop - hull.start;
  assign expected_range = (!range_valid || hull_span[31]) ? '{start: seq, stop: seq_stop} : hull;
  assign next_range.start = keep_start ? range_now.start : seq;
  assign next_range.stop = keep_stop ? range_now.stop : seq_stop;

  a_range_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> overlap == expected_overlap);

  a_range_hull :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && add_range |-> next_range == expected_range);

endmodule

bind mgd_flow_side mgd_flow_side_chk u_flow_side_chk (
    .clk(clk),
    .rst_n(rst_n),
    .decide(completion_2_q && tracked_2_q),
    .tcp(packet_2_q.tcp),
    .seq(packet_2_q.seq),
    .length(packet_2_q.length),
    .range_valid(range_valid_now),
    .range_now(range_now),
    .overlap(overlap),
    .add_range(next_range),
    .keep_start(next_keep_start),
    .keep_stop(next_keep_stop)
);
