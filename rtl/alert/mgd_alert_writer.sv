// Alert ring writer
//
// The record at the head of the queue is checked for room against the issue
// index, which runs ahead of the producer index by the records in flight,
// and then written as two bursts of four 128-bit beats, one per ring entry.
// Every burst uses the same AXI ID, so responses return in issue order, and
// the producer index moves by two on the second response of each record.
module mgd_alert_writer
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Record queue head
    input  logic          head_valid,
    input  alert_record_t head,
    output logic          head_pop,

    // Ring registers
    input  logic [ HOST_ADDR_W-1:0] ring_base,
    input  logic [ RING_SIZE_W-1:0] ring_size,
    input  logic [RING_INDEX_W-1:0] ring_consumer,
    output logic [RING_INDEX_W-1:0] ring_producer,

    // Host write channels
    output logic [    HOST_ID_W-1:0] host_awid,
    output logic [  HOST_ADDR_W-1:0] host_awaddr,
    output logic [              7:0] host_awlen,
    output logic [              2:0] host_awsize,
    output logic [              1:0] host_awburst,
    output logic                     host_awvalid,
    input  logic                     host_awready,
    output logic [  HOST_DATA_W-1:0] host_wdata,
    output logic [HOST_DATA_W/8-1:0] host_wstrb,
    output logic                     host_wlast,
    output logic                     host_wvalid,
    input  logic                     host_wready,
    input  logic [    HOST_ID_W-1:0] host_bid,
    input  logic [              1:0] host_bresp,
    input  logic                     host_bvalid,
    output logic                     host_bready,

    // Outcome pulses
    output logic published,
    output logic ring_drop,
    output logic write_error
);

  localparam int unsigned BEATS_PER_ENTRY = ALERT_ENTRY_BYTES / (HOST_DATA_W / 8);
  localparam int unsigned BEATS = 2 * BEATS_PER_ENTRY;
  localparam int unsigned BEAT_W = $clog2(BEATS + 1);
  localparam int unsigned INFLIGHT_W = $clog2(ALERT_INFLIGHT + 1);
  localparam int unsigned ENTRY_SHIFT = $clog2(ALERT_ENTRY_BYTES);

  // Record bytes as they sit in the two ring entries
  function automatic logic [8*ALERT_RECORD_BYTES-1:0] record_image(input alert_record_t record);
    logic [8*ALERT_RECORD_BYTES-1:0] image;
    image = '0;
    for (int index = 0; index < 16; index++) begin
      image[8*index+:8] = record.desc.tuple.src_ip[127-8*index-:8];
      image[8*(16+index)+:8] = record.desc.tuple.dst_ip[127-8*index-:8];
    end
    image[8*32+:16] = record.desc.tuple.src_port;
    image[8*34+:16] = record.desc.tuple.dst_port;
    image[8*36+:8]  = record.desc.tuple.protocol;
    image[8*37+:8]  = 8'({record.desc.port, record.desc.tuple.ipv6});
    image[8*38+:8]  = 8'(record.action);
    image[8*39+:8]  = 8'(record.recorded);
    image[8*40+:64] = record.desc.timestamp;
    image[8*48+:32] = 32'(record.occurrences);
    image[8*52+:32] = 32'(record.qualifying);
    image[8*56+:16] = 16'(record.deciding_sig);
    image[8*58+:16] = record.image_gen;
    image[8*60+:32] = record.desc.tcp_seq;
    for (int slot = 0; slot < RECORD_EVENTS; slot++) begin
      image[8*(64+4*slot)+:16] = 16'(record.events[slot].sig);
      image[8*(66+4*slot)+:16] = 16'(record.events[slot].end_offset);
    end
    return image;
  endfunction

  // Ring registers, sampled once more to keep them off the input paths
  logic [ HOST_ADDR_W-1:0] ring_base_q;
  logic [ RING_SIZE_W-1:0] ring_size_q;
  logic [RING_INDEX_W-1:0] ring_consumer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_consumer_q <= '0;
    end else begin
      ring_base_q <= ring_base;
      ring_size_q <= ring_size;
      ring_consumer_q <= ring_consumer;
    end
  end

  // Ring arithmetic
  logic [RING_INDEX_W-1:0] ring_mask;
  logic ring_off;
  logic [RING_INDEX_W-1:0] issue_index_q;
  logic [RING_INDEX_W-1:0] producer_q;
  logic [RING_INDEX_W-1:0] free_entries;
  logic room;

  assign ring_off = (ring_size_q == '0);
  assign ring_mask = RING_INDEX_W'(ring_size_q - 1'b1);
  assign free_entries = (ring_consumer_q - issue_index_q - 1'b1) & ring_mask;
  assign room = !ring_off && (free_entries >= RING_INDEX_W'(2));

  // Record choice
  logic active_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic [INFLIGHT_W-1:0] inflight_next;
  logic [INFLIGHT_W-1:0] discard_q;
  logic decide;
  logic start;
  logic drop;
  logic done;

  logic discard;

  // A drop waits while a discarded record completes, so the two never need
  // one counter pulse in the same cycle.
  assign decide = head_valid && !active_q && !discard;
  assign drop   = decide && !room;
  assign start  = decide && room && (inflight_q != INFLIGHT_W'(ALERT_INFLIGHT));

  // Entry addresses, computed ahead over two cycles: the low bits with the
  // index, then the carry into the high bits. The result lags the issue index
  // and the ring base by two cycles, which is safe because a record is
  // active for at least nine cycles after the index moves, and the base is
  // written while the ring is off, long before the size that turns it on.
  localparam int unsigned LOW_W = RING_INDEX_W + ENTRY_SHIFT;

  logic [LOW_W:0] addr_low_q[2];
  logic [HOST_ADDR_W-LOW_W-1:0] addr_high_q;
  logic [HOST_ADDR_W-1:0] addr_next_q[2];
  logic [HOST_ADDR_W-1:0] entry_addr_q[2];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < 2; entry++) begin
      addr_low_q[entry] <= {1'b0, ring_base_q[LOW_W-1:0]}
          + {1'b0, issue_index_q + RING_INDEX_W'(entry), ENTRY_SHIFT'(0)};
      addr_next_q[entry] <= {
        addr_high_q + (HOST_ADDR_W - LOW_W)'(addr_low_q[entry][LOW_W]), addr_low_q[entry][LOW_W-1:0]
      };
      if (start) begin
        entry_addr_q[entry] <= addr_next_q[entry];
      end
    end
    addr_high_q <= ring_base_q[HOST_ADDR_W-1:LOW_W];
  end

  // Address channel
  logic [1:0] aw_count_q;
  logic awvalid_q;
  logic [HOST_ADDR_W-1:0] awaddr_q;
  logic aw_load;

  assign aw_load = active_q && (aw_count_q != 2'd2) && (!awvalid_q || host_awready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_load) begin
      awvalid_q <= 1'b1;
    end else if (host_awready) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      awaddr_q <= entry_addr_q[aw_count_q[0]];
    end
  end

  // Data channel
  logic [BEAT_W-1:0] w_beat_q;
  logic wvalid_q;
  logic wlast_q;
  logic [HOST_DATA_W-1:0] wdata_q;
  logic w_load;
  logic [8*ALERT_RECORD_BYTES-1:0] head_image;

  assign head_image = record_image(head);
  assign w_load = active_q && (w_beat_q != BEAT_W'(BEATS)) && (!wvalid_q || host_wready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
    end else if (w_load) begin
      wvalid_q <= 1'b1;
    end else if (host_wready) begin
      wvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlast_q <= 1'b0;
    end else if (w_load) begin
      wlast_q <= (w_beat_q[$clog2(BEATS_PER_ENTRY)-1:0] == '1);
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      wdata_q <= head_image[HOST_DATA_W*w_beat_q[BEAT_W-2:0]+:HOST_DATA_W];
    end
  end

  // Record progress
  assign done = active_q && (aw_count_q == 2'd2) && (w_beat_q == BEAT_W'(BEATS));
  assign head_pop = drop || done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      aw_count_q <= '0;
      w_beat_q   <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
      end else if (done) begin
        active_q <= 1'b0;
      end
      if (done) begin
        aw_count_q <= '0;
      end else if (aw_load) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
      if (done) begin
        w_beat_q <= '0;
      end else if (w_load) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  // Write responses
  logic bready_q;
  logic response_valid_q;
  logic [1:0] response_status_q;
  logic b_fire;
  logic b_second_q;
  logic complete;
  logic publish;

  // A response is taken into a register before it is counted, because the
  // path from host_bvalid through the record choice to the issue index is
  // longer than the input budget. A response with no record in flight, left
  // over from before a reset, is taken and ignored.
  assign b_fire   = response_valid_q && (inflight_q != '0);
  assign complete = b_fire && b_second_q;

  // A record still in flight when the ring is switched off is never
  // published, so a late response cannot move the index of the next ring.
  assign publish  = complete && !ring_off && (discard_q == '0);
  assign discard  = complete && !publish;

  always_comb begin
    inflight_next = inflight_q;
    if (start && !complete) begin
      inflight_next = inflight_q + 1'b1;
    end else if (complete && !start) begin
      inflight_next = inflight_q - 1'b1;
    end
  end

  // Hold bready low for the first cycle out of reset, as every other port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
      response_valid_q <= 1'b0;
      response_status_q <= '0;
      b_second_q <= 1'b0;
      inflight_q <= '0;
      discard_q <= '0;
    end else begin
      bready_q <= 1'b1;
      response_valid_q <= host_bvalid && bready_q;
      if (host_bvalid && bready_q) begin
        response_status_q <= host_bresp;
      end
      if (b_fire) begin
        b_second_q <= !b_second_q;
      end
      inflight_q <= inflight_next;
      if (ring_off) begin
        discard_q <= inflight_next;
      end else if (complete && (discard_q != '0)) begin
        discard_q <= discard_q - 1'b1;
      end
    end
  end

  // Indices
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_q <= '0;
      producer_q <= '0;
    end else if (ring_off) begin
      issue_index_q <= '0;
      producer_q <= '0;
    end else begin
      if (start) begin
        issue_index_q <= (issue_index_q + RING_INDEX_W'(2)) & ring_mask;
      end
      if (publish) begin
        producer_q <= (producer_q + RING_INDEX_W'(2)) & ring_mask;
      end
    end
  end

  // Outcome pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      published   <= 1'b0;
      ring_drop   <= 1'b0;
      write_error <= 1'b0;
    end else begin
      published   <= publish;
      ring_drop   <= drop || discard;
      write_error <= b_fire && (response_status_q != 2'b00);
    end
  end

  // Outputs
  assign ring_producer = producer_q;
  assign host_awid = HOST_ID_ALERT;
  assign host_awaddr = awaddr_q;
  assign host_awlen = 8'(BEATS_PER_ENTRY - 1);
  assign host_awsize = 3'($clog2(HOST_DATA_W / 8));
  assign host_awburst = 2'b01;
  assign host_awvalid = awvalid_q;
  assign host_wdata = wdata_q;
  assign host_wstrb = '1;
  assign host_wlast = wlast_q;
  assign host_wvalid = wvalid_q;
  assign host_bready = bready_q;

  // Only one write ID is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_bid = ^host_bid;

endmodule
