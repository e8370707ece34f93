// Flow tracker: ties TCP and UDP packets to their flows
//
// Each descriptor is hashed into the flow index, its record is found in the
// context cache or read from DRAM, and it leaves in descriptor order with its
// flow handle, TCP case and predecessor link. Carry reads, carry writes,
// completions and release notices use a side path that never waits for
// lookups, so packets in flight always drain.
/* verilator lint_off UNUSEDSIGNAL */  // inputs are read once the tracker body is built
module mgd_flow_tracker
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and time
    input  logic [           31:0] flow_seed          [3],
    input  logic [           31:0] flow_timeout,
    input  logic [DRAM_ADDR_W-1:0] flow_table_base,
    input  logic [           31:0] flow_sweep_interval,
    input  logic [           63:0] time_ns,
    output logic                   index_ready,

    // Parser descriptors
    input  logic      desc_valid,
    output logic      desc_ready,
    input  pkt_desc_t desc,
    input  logic      desc_scan,

    // Flow descriptors to the dispatcher
    output logic       flow_desc_valid,
    input  logic       flow_desc_ready,
    output flow_desc_t flow_desc,

    // Carry read for a flow that moves to another slice
    input  logic         carry_read_valid,
    output logic         carry_read_ready,
    input  flow_handle_t carry_read_flow,
    input  pkt_id_t      carry_read_id,
    output logic         carry_resp_valid,
    output pkt_id_t      carry_resp_id,
    output carry_t       carry_resp,

    // Carry writes from the slices, and their acknowledge
    input  logic         [SLICES-1:0] carry_write_valid,
    input  pkt_id_t                   carry_write_id   [SLICES],
    input  carry_t                    carry_write      [SLICES],
    output logic                      carry_ack_valid,
    output pkt_id_t                   carry_ack_id,
    output flow_handle_t              carry_ack_flow,

    // Completions and their results
    input  logic             completion_valid,
    output logic             completion_ready,
    input  flow_completion_t completion,
    output logic             result_valid,
    output flow_result_t     result,

    // Release notices
    input logic    notice_valid,
    input pkt_id_t notice_id,

    // DRAM AXI4 master
    output logic [    DRAM_ID_W-1:0] dram_awid,
    output logic [  DRAM_ADDR_W-1:0] dram_awaddr,
    output logic [              7:0] dram_awlen,
    output logic [              2:0] dram_awsize,
    output logic [              1:0] dram_awburst,
    output logic                     dram_awvalid,
    input  logic                     dram_awready,
    output logic [  DRAM_DATA_W-1:0] dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] dram_wstrb,
    output logic                     dram_wlast,
    output logic                     dram_wvalid,
    input  logic                     dram_wready,
    input  logic [    DRAM_ID_W-1:0] dram_bid,
    input  logic [              1:0] dram_bresp,
    input  logic                     dram_bvalid,
    output logic                     dram_bready,
    output logic [    DRAM_ID_W-1:0] dram_arid,
    output logic [  DRAM_ADDR_W-1:0] dram_araddr,
    output logic [              7:0] dram_arlen,
    output logic [              2:0] dram_arsize,
    output logic [              1:0] dram_arburst,
    output logic                     dram_arvalid,
    input  logic                     dram_arready,
    input  logic [    DRAM_ID_W-1:0] dram_rid,
    input  logic [  DRAM_DATA_W-1:0] dram_rdata,
    input  logic [              1:0] dram_rresp,
    input  logic                     dram_rlast,
    input  logic                     dram_rvalid,
    output logic                     dram_rready,

    // Counter pulses, one bit per counter index
    output logic [COUNTERS-1:0] count_pulse
);

  // Not built yet: every output idle
  assign index_ready = 1'b0;
  assign desc_ready = 1'b0;
  assign flow_desc_valid = 1'b0;
  assign flow_desc = '0;
  assign carry_read_ready = 1'b0;
  assign carry_resp_valid = 1'b0;
  assign carry_resp_id = '0;
  assign carry_resp = '0;
  assign carry_ack_valid = 1'b0;
  assign carry_ack_id = '0;
  assign carry_ack_flow = '0;
  assign completion_ready = 1'b0;
  assign result_valid = 1'b0;
  assign result = '0;
  assign dram_awid = '0;
  assign dram_awaddr = '0;
  assign dram_awlen = '0;
  assign dram_awsize = '0;
  assign dram_awburst = '0;
  assign dram_awvalid = 1'b0;
  assign dram_wdata = '0;
  assign dram_wstrb = '0;
  assign dram_wlast = 1'b0;
  assign dram_wvalid = 1'b0;
  assign dram_bready = 1'b0;
  assign dram_arid = '0;
  assign dram_araddr = '0;
  assign dram_arlen = '0;
  assign dram_arsize = '0;
  assign dram_arburst = '0;
  assign dram_arvalid = 1'b0;
  assign dram_rready = 1'b0;
  assign count_pulse = '0;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
