// Descriptor queue in front of the flow tracker
//
// Descriptors wait here, in arrival order, while the tracker waits on DRAM.
// The queue has one entry per buffer cell, and every queued packet holds at
// least one cell, so it never refuses a descriptor and a slow tracker fills
// the packet buffer instead. Entries sit in a RAM, and a four-entry output
// queue on flops is kept filled ahead of the tracker. A descriptor that finds
// the queue empty goes straight to the output queue.
module mgd_flow_queue
  import mgd_pkg::*;
#(
    parameter int unsigned DEPTH = CELLS
) (
    input  logic      clk,
    input  logic      rst_n,
    // from the scan policy
    input  logic      desc_valid,
    output logic      desc_ready,
    input  pkt_desc_t desc,
    input  logic      desc_scan,
    // to the flow tracker
    output logic      tracker_desc_valid,
    input  logic      tracker_desc_ready,
    output pkt_desc_t tracker_desc,
    output logic      tracker_desc_scan
);

  localparam int unsigned ENTRY_W = $bits(pkt_desc_t) + 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // The RAM is addressed by a wrapping pointer, so its depth is a power of two
  if (DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("mgd_flow_queue needs a power-of-two depth");
  end

  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [ENTRY_W-1:0] ram_read_data;
  logic [ADDR_W-1:0] write_pointer_q;
  logic [ADDR_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic [COUNT_W-1:0] count_q;
  logic read_s1_q;
  logic read_s2_q;
  logic desc_ready_q;
  logic out_push;
  logic [ENTRY_W-1:0] out_push_data;
  logic [ENTRY_W-1:0] out_data;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_room;
  /* verilator lint_off UNUSEDSIGNAL */  // room is kept by the read credit below
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push = desc_valid && desc_ready_q;
  assign pop = tracker_desc_valid && tracker_desc_ready;

  // Output queue credit. A RAM read reaches the output queue two cycles
  // later, so reads in both of those cycles count against its room.
  assign out_room = 32'(out_count) + 32'(read_s1_q) + 32'(read_s2_q) < OUT_DEPTH;
  assign ram_read = (ram_count_q != '0) && out_room;
  assign bypass = push && (ram_count_q == '0) && !read_s1_q && !read_s2_q && out_room;
  assign ram_write = push && !bypass;

  mgd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (ram_read),
      .read_addr (read_pointer_q),
      .read_data (ram_read_data),
      .write_en  (ram_write),
      .write_addr(write_pointer_q),
      .write_data({desc_scan, desc})
  );

  // Read data is registered on its way in, so the RAM output drives flops only
  logic [ENTRY_W-1:0] read_data_q;

  always_ff @(posedge clk) begin
    if (read_s1_q) begin
      read_data_q <= ram_read_data;
    end
  end

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
      desc_ready_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (ram_read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      ram_count_q <= ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      read_s1_q <= ram_read;
      read_s2_q <= read_s1_q;
      desc_ready_q <= (count_q + COUNT_W'(push) - COUNT_W'(pop)) != COUNT_W'(DEPTH);
    end
  end

  // The bypass and a RAM read never reach the output queue in one cycle,
  // because the bypass needs both read stages empty
  assign out_push = bypass || read_s2_q;
  assign out_push_data = read_s2_q ? read_data_q : {desc_scan, desc};

  mgd_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_push_data),
      .out_valid(tracker_desc_valid),
      .out_ready(tracker_desc_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign desc_ready = desc_ready_q;
  assign {tracker_desc_scan, tracker_desc} = out_data;

endmodule
