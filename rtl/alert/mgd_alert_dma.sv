// Alert DMA
//
// Descriptors are kept from parse time, and each alert, drop or drop-flow
// verdict becomes a record in a queue of ALERT_QUEUE_DEPTH records plus the
// one being written. The verdict path never waits: a record that finds the
// queue full is dropped and counted. The writer moves records into the host ring and publishes
// the producer index after their write responses, and the coalescing logic
// raises the alert interrupt bit.
module mgd_alert_dma
  import mgd_pkg::*;
#(
    parameter int unsigned SOURCES = SLICES
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] time_ns,

    // Descriptors at parse time and verdicts as release takes them
    input logic                    desc_valid,
    input pkt_desc_t               desc,
    input logic      [SOURCES-1:0] verdict_valid,
    input verdict_t                verdict      [SOURCES],

    // Ring and coalescing registers
    input  logic [ HOST_ADDR_W-1:0] ring_base,
    input  logic [ RING_SIZE_W-1:0] ring_size,
    input  logic [RING_INDEX_W-1:0] ring_consumer,
    output logic [RING_INDEX_W-1:0] ring_producer,
    input  logic [            15:0] coalesce_count,
    input  logic [            31:0] coalesce_time,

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

    // Counter pulses and interrupt events
    output logic count_written,
    output logic count_ring_drop,
    output logic count_queue_drop,
    output logic count_write_error,
    output logic irq_written,
    output logic irq_dropped
);

  localparam int unsigned RECORD_W = $bits(alert_record_t);

  // Records
  logic record_valid;
  alert_record_t record;

  mgd_alert_capture #(
      .SOURCES(SOURCES)
  ) u_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .desc_valid   (desc_valid),
      .desc         (desc),
      .verdict_valid(verdict_valid),
      .verdict      (verdict),
      .record_valid (record_valid),
      .record       (record)
  );

  // Queue
  logic queue_ready;
  logic head_valid;
  logic head_pop;
  logic [RECORD_W-1:0] head_data;

  mgd_alert_queue #(
      .DEPTH(ALERT_QUEUE_DEPTH),
      .WIDTH(RECORD_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_valid),
      .in_ready (queue_ready),
      .in_data  (record),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_data)
  );

  // Ring writer
  logic published;
  logic ring_drop;
  logic write_error;

  mgd_alert_writer u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid),
      .head         (alert_record_t'(head_data)),
      .head_pop     (head_pop),
      .ring_base    (ring_base),
      .ring_size    (ring_size),
      .ring_consumer(ring_consumer),
      .ring_producer(ring_producer),
      .host_awid    (host_awid),
      .host_awaddr  (host_awaddr),
      .host_awlen   (host_awlen),
      .host_awsize  (host_awsize),
      .host_awburst (host_awburst),
      .host_awvalid (host_awvalid),
      .host_awready (host_awready),
      .host_wdata   (host_wdata),
      .host_wstrb   (host_wstrb),
      .host_wlast   (host_wlast),
      .host_wvalid  (host_wvalid),
      .host_wready  (host_wready),
      .host_bid     (host_bid),
      .host_bresp   (host_bresp),
      .host_bvalid  (host_bvalid),
      .host_bready  (host_bready),
      .published    (published),
      .ring_drop    (ring_drop),
      .write_error  (write_error)
  );

  // Interrupt coalescing
  mgd_alert_coalesce u_coalesce (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_ns       (time_ns),
      .published     (published),
      .coalesce_count(coalesce_count),
      .coalesce_time (coalesce_time),
      .irq_written   (irq_written)
  );

  // Counter pulses
  logic queue_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_drop_q <= 1'b0;
      irq_dropped  <= 1'b0;
    end else begin
      queue_drop_q <= record_valid && !queue_ready;
      irq_dropped  <= (record_valid && !queue_ready) || ring_drop;
    end
  end

  assign count_written = published;
  assign count_ring_drop = ring_drop;
  assign count_queue_drop = queue_drop_q;
  assign count_write_error = write_error;

endmodule
