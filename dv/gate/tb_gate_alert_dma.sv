// Routed alert DMA from unknown register state through reset
module tb_gate_alert_dma;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic [63:0] time_ns;
  logic desc_valid;
  pkt_desc_t desc;
  logic [SLICES-1:0] verdict_valid;
  logic [SLICES*$bits(verdict_t)-1:0] verdict;
  logic [HOST_ADDR_W-1:0] ring_base;
  logic [RING_SIZE_W-1:0] ring_size;
  logic [RING_INDEX_W-1:0] ring_consumer;
  logic [RING_INDEX_W-1:0] ring_producer;
  logic [15:0] coalesce_count;
  logic [31:0] coalesce_time;
  logic [HOST_ID_W-1:0] host_awid;
  logic [HOST_ADDR_W-1:0] host_awaddr;
  logic [7:0] host_awlen;
  logic [2:0] host_awsize;
  logic [1:0] host_awburst;
  logic host_awvalid;
  logic host_awready;
  logic [HOST_DATA_W-1:0] host_wdata;
  logic [HOST_DATA_W/8-1:0] host_wstrb;
  logic host_wlast;
  logic host_wvalid;
  logic host_wready;
  logic [HOST_ID_W-1:0] host_bid;
  logic [1:0] host_bresp;
  logic host_bvalid;
  logic host_bready;
  logic count_written;
  logic count_ring_drop;
  logic count_queue_drop;
  logic count_write_error;
  logic irq_written;
  logic irq_dropped;
  int errors;

  // The slice verdicts are an unpacked array in the RTL and one flat port in
  // the netlist
  mgd_alert_dma dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_ns          (time_ns),
      .desc_valid       (desc_valid),
      .desc             (desc),
      .verdict_valid    (verdict_valid),
      .verdict          (verdict),
      .ring_base        (ring_base),
      .ring_size        (ring_size),
      .ring_consumer    (ring_consumer),
      .ring_producer    (ring_producer),
      .coalesce_count   (coalesce_count),
      .coalesce_time    (coalesce_time),
      .host_awid        (host_awid),
      .host_awaddr      (host_awaddr),
      .host_awlen       (host_awlen),
      .host_awsize      (host_awsize),
      .host_awburst     (host_awburst),
      .host_awvalid     (host_awvalid),
      .host_awready     (host_awready),
      .host_wdata       (host_wdata),
      .host_wstrb       (host_wstrb),
      .host_wlast       (host_wlast),
      .host_wvalid      (host_wvalid),
      .host_wready      (host_wready),
      .host_bid         (host_bid),
      .host_bresp       (host_bresp),
      .host_bvalid      (host_bvalid),
      .host_bready      (host_bready),
      .count_written    (count_written),
      .count_ring_drop  (count_ring_drop),
      .count_queue_drop (count_queue_drop),
      .count_write_error(count_write_error),
      .irq_written      (irq_written),
      .irq_dropped      (irq_dropped)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // The time counts on as it does in the block
  always @(posedge clk) begin
    time_ns <= time_ns + 64'd2;
  end

  // Control outputs: the producer index, handshakes, counter pulses and
  // interrupts
  function automatic logic [RING_INDEX_W+8:0] control_outputs();
    return {
      ring_producer,
      host_awvalid,
      host_wvalid,
      host_bready,
      count_written,
      count_ring_drop,
      count_queue_drop,
      count_write_error,
      irq_written,
      irq_dropped
    };
  endfunction

  // The ring and coalescing settings are registers, known after reset, and
  // every alert payload and write response field is left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    time_ns = '0;
    desc_valid = 1'b0;
    desc = 'x;
    verdict_valid = '0;
    verdict = 'x;
    ring_base = '0;
    ring_size = '0;
    ring_consumer = '0;
    coalesce_count = 16'd1;
    coalesce_time = '0;
    host_awready = 1'b1;
    host_wready = 1'b1;
    host_bid = 'x;
    host_bresp = 'x;
    host_bvalid = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
