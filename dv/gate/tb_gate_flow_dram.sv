// Routed DRAM side of the flow tracker from unknown register state through reset
module tb_gate_flow_dram;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic [DRAM_ADDR_W-1:0] table_base;
  logic miss_free;
  logic [MISS_W-1:0] miss_free_index;
  logic [FLOW_RECORD_W-1:0] miss_query;
  logic [MISS_W-1:0] miss_of_record;
  logic miss_alloc;
  logic [FLOW_RECORD_W-1:0] miss_alloc_record;
  logic [ENTRY_W-1:0] miss_alloc_entry;
  logic miss_release;
  logic [MISS_W-1:0] miss_release_index;
  logic fill_valid;
  logic fill_error;
  logic fill_stale;
  logic [MISS_W-1:0] fill_miss;
  logic [ENTRY_W-1:0] fill_entry;
  flow_record_t fill_record;
  logic fill_take;
  logic writeback_free;
  logic writeback_reserve;
  logic [FLOW_RECORD_W-1:0] writeback_record;
  logic writeback_data_valid;
  flow_record_t writeback_data;
  logic [FLOW_RECORD_W-1:0] busy_query;
  logic busy_result;
  logic [FLOW_RECORD_W-1:0] sweep_query;
  logic sweep_busy;
  logic [MISS_W:0] misses_open;
  logic [DRAM_ID_W-1:0] dram_awid;
  logic [DRAM_ADDR_W-1:0] dram_awaddr;
  logic [7:0] dram_awlen;
  logic [2:0] dram_awsize;
  logic [1:0] dram_awburst;
  logic dram_awvalid;
  logic dram_awready;
  logic [DRAM_DATA_W-1:0] dram_wdata;
  logic [DRAM_DATA_W/8-1:0] dram_wstrb;
  logic dram_wlast;
  logic dram_wvalid;
  logic dram_wready;
  logic write_error;
  logic [DRAM_ID_W-1:0] dram_bid;
  logic [1:0] dram_bresp;
  logic dram_bvalid;
  logic dram_bready;
  logic [DRAM_ID_W-1:0] dram_arid;
  logic [DRAM_ADDR_W-1:0] dram_araddr;
  logic [7:0] dram_arlen;
  logic [2:0] dram_arsize;
  logic [1:0] dram_arburst;
  logic dram_arvalid;
  logic dram_arready;
  logic [DRAM_ID_W-1:0] dram_rid;
  logic [DRAM_DATA_W-1:0] dram_rdata;
  logic [1:0] dram_rresp;
  logic dram_rlast;
  logic dram_rvalid;
  logic dram_rready;
  int errors;

  mgd_flow_dram dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .table_base          (table_base),
      .miss_free           (miss_free),
      .miss_free_index     (miss_free_index),
      .miss_query          (miss_query),
      .miss_of_record      (miss_of_record),
      .miss_alloc          (miss_alloc),
      .miss_alloc_record   (miss_alloc_record),
      .miss_alloc_entry    (miss_alloc_entry),
      .miss_release        (miss_release),
      .miss_release_index  (miss_release_index),
      .fill_valid          (fill_valid),
      .fill_error          (fill_error),
      .fill_stale          (fill_stale),
      .fill_miss           (fill_miss),
      .fill_entry          (fill_entry),
      .fill_record         (fill_record),
      .fill_take           (fill_take),
      .writeback_free      (writeback_free),
      .writeback_reserve   (writeback_reserve),
      .writeback_record    (writeback_record),
      .writeback_data_valid(writeback_data_valid),
      .writeback_data      (writeback_data),
      .busy_query          (busy_query),
      .busy_result         (busy_result),
      .sweep_query         (sweep_query),
      .sweep_busy          (sweep_busy),
      .misses_open         (misses_open),
      .dram_awid           (dram_awid),
      .dram_awaddr         (dram_awaddr),
      .dram_awlen          (dram_awlen),
      .dram_awsize         (dram_awsize),
      .dram_awburst        (dram_awburst),
      .dram_awvalid        (dram_awvalid),
      .dram_awready        (dram_awready),
      .dram_wdata          (dram_wdata),
      .dram_wstrb          (dram_wstrb),
      .dram_wlast          (dram_wlast),
      .dram_wvalid         (dram_wvalid),
      .dram_wready         (dram_wready),
      .write_error         (write_error),
      .dram_bid            (dram_bid),
      .dram_bresp          (dram_bresp),
      .dram_bvalid         (dram_bvalid),
      .dram_bready         (dram_bready),
      .dram_arid           (dram_arid),
      .dram_araddr         (dram_araddr),
      .dram_arlen          (dram_arlen),
      .dram_arsize         (dram_arsize),
      .dram_arburst        (dram_arburst),
      .dram_arvalid        (dram_arvalid),
      .dram_arready        (dram_arready),
      .dram_rid            (dram_rid),
      .dram_rdata          (dram_rdata),
      .dram_rresp          (dram_rresp),
      .dram_rlast          (dram_rlast),
      .dram_rvalid         (dram_rvalid),
      .dram_rready         (dram_rready)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the handshakes to the cache and on the AXI4 channels,
  // the busy answers, the open miss count and the error pulse
  function automatic logic [MISS_W+11:0] control_outputs();
    return {
      miss_free,
      fill_valid,
      writeback_free,
      busy_result,
      sweep_busy,
      misses_open,
      write_error,
      dram_awvalid,
      dram_wvalid,
      dram_bready,
      dram_arvalid,
      dram_rready
    };
  endfunction

  // The table base is a known setting. No miss, write-back or DRAM response
  // is offered, and the queried records are unknown.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    table_base = '0;
    miss_query = 'x;
    miss_alloc = 1'b0;
    miss_alloc_record = 'x;
    miss_alloc_entry = 'x;
    miss_release = 1'b0;
    miss_release_index = 'x;
    fill_take = 1'b0;
    writeback_reserve = 1'b0;
    writeback_record = 'x;
    writeback_data_valid = 1'b0;
    writeback_data = 'x;
    busy_query = 'x;
    sweep_query = 'x;
    dram_awready = 1'b1;
    dram_wready = 1'b1;
    dram_bid = 'x;
    dram_bresp = 'x;
    dram_bvalid = 1'b0;
    dram_arready = 1'b1;
    dram_rid = 'x;
    dram_rdata = 'x;
    dram_rresp = 'x;
    dram_rlast = 1'bx;
    dram_rvalid = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
