// Routed register block from unknown register state through reset
module tb_gate_regs;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned FLOW_SEEDS = 3;
  localparam int unsigned FIELDS_W = 2 + CLASSES + (CELL_W + 1) + FLOW_SEEDS * 32 + 32 +
      2 * HOST_ADDR_W + 32 + 17 + 16 + 16 + 32 + DRAM_ADDR_W + 32;

  logic clk;
  logic rst_n;
  logic [CSR_ADDR_W-1:0] csr_awaddr;
  logic csr_awvalid;
  logic csr_awready;
  logic [CSR_DATA_W-1:0] csr_wdata;
  logic [CSR_DATA_W/8-1:0] csr_wstrb;
  logic csr_wvalid;
  logic csr_wready;
  logic [1:0] csr_bresp;
  logic csr_bvalid;
  logic csr_bready;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic csr_arvalid;
  logic csr_arready;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [1:0] csr_rresp;
  logic csr_rvalid;
  logic csr_rready;
  logic regs_scan_enable;
  logic regs_fail_closed;
  logic [CLASSES-1:0] regs_class_drop;
  logic [CELL_W:0] regs_overload_threshold;
  logic [FLOW_SEEDS*32-1:0] regs_flow_seed;
  logic [31:0] regs_flow_timeout;
  logic [HOST_ADDR_W-1:0] regs_table_addr;
  logic [31:0] regs_table_len;
  logic regs_table_start;
  logic [HOST_ADDR_W-1:0] regs_ring_base;
  logic [16:0] regs_ring_size;
  logic [15:0] regs_ring_consumer;
  logic [15:0] regs_coalesce_count;
  logic [31:0] regs_coalesce_time;
  logic [DRAM_ADDR_W-1:0] regs_flow_table_base;
  logic [31:0] regs_flow_sweep_interval;
  logic status_ready;
  logic status_active_epoch;
  logic status_image_valid;
  logic status_load_busy;
  logic [3:0] status_table_result;
  logic [IMAGE_GEN_W-1:0] status_image_gen;
  logic [15:0] status_ring_producer;
  logic [IRQ_BITS-1:0] irq_event;
  logic irq;
  logic [COUNTERS-1:0] counter_increment;
  logic [SLICE_W:0] carry_mismatch_amount;
  logic unrecorded_valid;
  logic [EVENT_COUNT_W+SLICE_W-1:0] unrecorded_amount;
  logic [1:0] drop_flow_amount;
  logic [SLICES-1:0] profile_valid;
  logic [SLICES*16-1:0] profile_value;
  int errors;

  // The flow seeds and profile values are unpacked arrays in the RTL and
  // flat ports in the netlist
  mgd_regs dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_awaddr              (csr_awaddr),
      .csr_awvalid             (csr_awvalid),
      .csr_awready             (csr_awready),
      .csr_wdata               (csr_wdata),
      .csr_wstrb               (csr_wstrb),
      .csr_wvalid              (csr_wvalid),
      .csr_wready              (csr_wready),
      .csr_bresp               (csr_bresp),
      .csr_bvalid              (csr_bvalid),
      .csr_bready              (csr_bready),
      .csr_araddr              (csr_araddr),
      .csr_arvalid             (csr_arvalid),
      .csr_arready             (csr_arready),
      .csr_rdata               (csr_rdata),
      .csr_rresp               (csr_rresp),
      .csr_rvalid              (csr_rvalid),
      .csr_rready              (csr_rready),
      .regs_scan_enable        (regs_scan_enable),
      .regs_fail_closed        (regs_fail_closed),
      .regs_class_drop         (regs_class_drop),
      .regs_overload_threshold (regs_overload_threshold),
      .regs_flow_seed          (regs_flow_seed),
      .regs_flow_timeout       (regs_flow_timeout),
      .regs_table_addr         (regs_table_addr),
      .regs_table_len          (regs_table_len),
      .regs_table_start        (regs_table_start),
      .regs_ring_base          (regs_ring_base),
      .regs_ring_size          (regs_ring_size),
      .regs_ring_consumer      (regs_ring_consumer),
      .regs_coalesce_count     (regs_coalesce_count),
      .regs_coalesce_time      (regs_coalesce_time),
      .regs_flow_table_base    (regs_flow_table_base),
      .regs_flow_sweep_interval(regs_flow_sweep_interval),
      .status_ready            (status_ready),
      .status_active_epoch     (status_active_epoch),
      .status_image_valid      (status_image_valid),
      .status_load_busy        (status_load_busy),
      .status_table_result     (status_table_result),
      .status_image_gen        (status_image_gen),
      .status_ring_producer    (status_ring_producer),
      .irq_event               (irq_event),
      .irq                     (irq),
      .counter_increment       (counter_increment),
      .carry_mismatch_amount   (carry_mismatch_amount),
      .unrecorded_valid        (unrecorded_valid),
      .unrecorded_amount       (unrecorded_amount),
      .drop_flow_amount        (drop_flow_amount),
      .profile_valid           (profile_valid),
      .profile_value           (profile_value)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the bus handshakes, the interrupt, the table start
  // pulse and every control field, which the other units act on from the
  // first cycle. The read data and both responses are read only with their
  // valids.
  function automatic logic [FIELDS_W+6:0] control_outputs();
    return {
      csr_awready,
      csr_wready,
      csr_bvalid,
      csr_arready,
      csr_rvalid,
      irq,
      regs_table_start,
      regs_scan_enable,
      regs_fail_closed,
      regs_class_drop,
      regs_overload_threshold,
      regs_flow_seed,
      regs_flow_timeout,
      regs_table_addr,
      regs_table_len,
      regs_ring_base,
      regs_ring_size,
      regs_ring_consumer,
      regs_coalesce_count,
      regs_coalesce_time,
      regs_flow_table_base,
      regs_flow_sweep_interval
    };
  endfunction

  // Idle bus and counter inputs are known, with the amounts that count in
  // every cycle at 0. The status inputs, which reach only the read data, and
  // the amounts and profile values that have a valid are left unknown.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    csr_awaddr = 'x;
    csr_awvalid = 1'b0;
    csr_wdata = 'x;
    csr_wstrb = 'x;
    csr_wvalid = 1'b0;
    csr_bready = 1'b1;
    csr_araddr = 'x;
    csr_arvalid = 1'b0;
    csr_rready = 1'b1;
    status_ready = 'x;
    status_active_epoch = 'x;
    status_image_valid = 'x;
    status_load_busy = 'x;
    status_table_result = 'x;
    status_image_gen = 'x;
    status_ring_producer = 'x;
    irq_event = '0;
    counter_increment = '0;
    carry_mismatch_amount = '0;
    unrecorded_valid = 1'b0;
    unrecorded_amount = 'x;
    drop_flow_amount = '0;
    profile_valid = '0;
    profile_value = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
