// AXI4 write rules of the alert ring writer, and the producer index that
// moves only over entries whose write responses are in
module mgd_alert_writer_chk
  import mgd_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic [             HOST_ADDR_W-1:0] host_awaddr,
    input logic [                         7:0] host_awlen,
    input logic                                host_awvalid,
    input logic                                host_awready,
    input logic [             HOST_DATA_W-1:0] host_wdata,
    input logic                                host_wlast,
    input logic                                host_wvalid,
    input logic                                host_wready,
    input logic                                host_bvalid,
    input logic                                host_bready,
    input logic [             RING_SIZE_W-1:0] ring_size_q,
    input logic [            RING_INDEX_W-1:0] ring_producer,
    input logic [$clog2(ALERT_INFLIGHT+1)-1:0] inflight_q
);

  // Requests hold until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_awvalid && !host_awready |=> host_awvalid && $stable(
      host_awaddr
  ) && $stable(
      host_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_wvalid && !host_wready |=> host_wvalid && $stable(
      host_wdata
  ) && $stable(
      host_wlast
  ));

  // One entry per burst, never across a 4 KB boundary
  a_aw_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_awvalid |-> host_awaddr[5:0] == '0 && host_awlen == 8'd3);

  // Last beat on every fourth beat
  logic [1:0] beat_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (host_wvalid && host_wready) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  a_wlast_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_wvalid |-> host_wlast == (beat_q == 2'd3));

  // Producer index after the responses: entries published never outnumber
  // write responses received, and the index moves one record at a time
  logic [RING_INDEX_W-1:0] mask;
  logic [RING_INDEX_W-1:0] step;
  logic [RING_INDEX_W-1:0] producer_prev_q;
  logic [RING_SIZE_W-1:0] size_prev_q;
  logic moved;
  longint unsigned responses_q;
  longint unsigned published_q;

  assign mask = RING_INDEX_W'(ring_size_q - 1'b1);
  assign step = (ring_producer - producer_prev_q) & mask;
  assign moved = (ring_size_q != '0) && (size_prev_q == ring_size_q) && (ring_producer != producer_prev_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      producer_prev_q <= '0;
      size_prev_q <= '0;
      responses_q <= 0;
      published_q <= 0;
    end else begin
      producer_prev_q <= ring_producer;
      size_prev_q <= ring_size_q;
      if (host_bvalid && host_bready) begin
        responses_q <= responses_q + 1;
      end
      if (moved) begin
        published_q <= published_q + longint'(step);
      end
    end
  end

  a_producer_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) published_q <= responses_q);
  a_producer_step :
  assert property (@(posedge clk) disable iff (!rst_n) moved |-> step == RING_INDEX_W'(2) && $past(
      host_bvalid && host_bready, 2
  ));
  a_producer_off :
  assert property (@(posedge clk) disable iff (!rst_n) ring_size_q == '0 |=> ring_producer == '0);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight_q) <= ALERT_INFLIGHT);

  // Nothing offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
    !host_awvalid && !host_wvalid && !host_bready);

endmodule

bind mgd_alert_writer mgd_alert_writer_chk u_mgd_alert_writer_chk (.*);
