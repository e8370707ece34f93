// Register file, 64-bit statistics counters and interrupt
//
// The AXI4-Lite slave serves one access at a time, a write ahead of a read
// that arrives in the same cycle. Its ready outputs come from registers, set
// in the cycle after a request is seen, so no path runs from a bus input to
// a bus output. Counters add one per increment pulse, or
// an amount where several sources can count in one cycle (unrecorded events,
// carry mismatches, drop-flow). The carry into the high word is registered to
// keep the adder short, so a low-word read latches the high word with any
// pending carry folded in.
module mgd_regs
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [  CSR_ADDR_W-1:0] csr_awaddr,
    input  logic                    csr_awvalid,
    output logic                    csr_awready,
    input  logic [  CSR_DATA_W-1:0] csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] csr_wstrb,
    input  logic                    csr_wvalid,
    output logic                    csr_wready,
    output logic [             1:0] csr_bresp,
    output logic                    csr_bvalid,
    input  logic                    csr_bready,
    input  logic [  CSR_ADDR_W-1:0] csr_araddr,
    input  logic                    csr_arvalid,
    output logic                    csr_arready,
    output logic [  CSR_DATA_W-1:0] csr_rdata,
    output logic [             1:0] csr_rresp,
    output logic                    csr_rvalid,
    input  logic                    csr_rready,

    // Control fields
    output logic                   regs_scan_enable,
    output logic                   regs_fail_closed,
    output logic [    CLASSES-1:0] regs_class_drop,
    output logic [       CELL_W:0] regs_overload_threshold,
    output logic [           31:0] regs_flow_seed          [3],
    output logic [           31:0] regs_flow_timeout,
    output logic [HOST_ADDR_W-1:0] regs_table_addr,
    output logic [           31:0] regs_table_len,
    output logic                   regs_table_start,
    output logic [HOST_ADDR_W-1:0] regs_ring_base,
    output logic [           16:0] regs_ring_size,
    output logic [           15:0] regs_ring_consumer,
    output logic [           15:0] regs_coalesce_count,
    output logic [           31:0] regs_coalesce_time,
    output logic [DRAM_ADDR_W-1:0] regs_flow_table_base,
    output logic [           31:0] regs_flow_sweep_interval,

    // Status
    input  logic                   status_ready,
    input  logic                   status_active_epoch,
    input  logic                   status_image_valid,
    input  logic                   status_load_busy,
    input  logic [            3:0] status_table_result,
    input  logic [IMAGE_GEN_W-1:0] status_image_gen,
    input  logic [           15:0] status_ring_producer,
    input  logic [   IRQ_BITS-1:0] irq_event,
    output logic                   irq,

    // Statistics
    input logic [             COUNTERS-1:0] counter_increment,
    input logic [                SLICE_W:0] carry_mismatch_amount,
    input logic                             unrecorded_valid,
    input logic [EVENT_COUNT_W+SLICE_W-1:0] unrecorded_amount,
    input logic [                      1:0] drop_flow_amount,
    input logic [               SLICES-1:0] profile_valid,
    input logic [                     15:0] profile_value        [SLICES]
);

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_WRITE_RESPONSE,
    BUS_READ_RESPONSE
  } bus_state_e;

  bus_state_e bus_state;
  logic bus_enabled;
  logic bus_write_ready;
  logic bus_read_ready;
  logic [CSR_ADDR_W-1:0] bus_write_addr;
  logic [CSR_DATA_W-1:0] bus_write_data;
  logic bus_write_fire;
  logic bus_read_fire;
  logic [CSR_DATA_W-1:0] bus_read_data;

  logic [31:0] counter_low[COUNTERS];
  logic [31:0] counter_high[COUNTERS];
  logic [COUNTERS-1:0] counter_carry;
  logic [31:0] counter_high_latch;
  logic counter_clear;

  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;

  logic [15:0] profile_min;
  logic [15:0] profile_max;

  // Bus handshake
  assign csr_awready = bus_write_ready;
  assign csr_wready = bus_write_ready;
  assign csr_arready = bus_read_ready;
  assign bus_write_fire = bus_write_ready && csr_awvalid && csr_wvalid;
  assign bus_read_fire = bus_read_ready && csr_arvalid;
  assign bus_write_addr = csr_awaddr;
  assign bus_write_data = csr_wdata;
  assign csr_bresp = 2'b00;
  assign csr_rresp = 2'b00;
  assign csr_bvalid = (bus_state == BUS_WRITE_RESPONSE);
  assign csr_rvalid = (bus_state == BUS_READ_RESPONSE);

  // Ready for one cycle after a request is seen in idle. A master holds its
  // valid until the handshake, so the request is still there when ready rises.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_write_ready <= 1'b0;
      bus_read_ready  <= 1'b0;
    end else begin
      bus_write_ready <= (bus_state == BUS_IDLE) && bus_enabled && !bus_write_ready
          && !bus_read_ready && csr_awvalid && csr_wvalid;
      bus_read_ready <= (bus_state == BUS_IDLE) && bus_enabled && !bus_write_ready
          && !bus_read_ready && csr_arvalid && !(csr_awvalid && csr_wvalid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_state <= BUS_IDLE;
    end else begin
      unique case (bus_state)
        BUS_IDLE: begin
          if (bus_write_fire) begin
            bus_state <= BUS_WRITE_RESPONSE;
          end else if (bus_read_fire) begin
            bus_state <= BUS_READ_RESPONSE;
          end
        end
        BUS_WRITE_RESPONSE: begin
          if (csr_bready) begin
            bus_state <= BUS_IDLE;
          end
        end
        BUS_READ_RESPONSE: begin
          if (csr_rready) begin
            bus_state <= BUS_IDLE;
          end
        end
        default: bus_state <= BUS_IDLE;
      endcase
    end
  end

  // Accept nothing until the first cycle out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_enabled <= 1'b0;
    end else begin
      bus_enabled <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bus_read_fire) begin
      csr_rdata <= bus_read_data;
    end
  end

  // Writable registers
  logic write_full;
  assign write_full = (csr_wstrb == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_scan_enable <= 1'b1;
      regs_fail_closed <= 1'b0;
      regs_class_drop <= CLASSES'(CLASS_ACTION_RESET) | (CLASSES'(1) << CLASS_MAC_ERROR);
      regs_overload_threshold <= (CELL_W + 1)'(OVERLOAD_THRESHOLD_RESET);
      // Distinct seeds, so the two rows of a flow differ before software
      // writes its own
      regs_flow_seed[0] <= 32'h9E37_79B9;
      regs_flow_seed[1] <= 32'h85EB_CA6B;
      regs_flow_seed[2] <= 32'hC2B2_AE35;
      regs_flow_timeout <= '0;
      regs_table_addr <= '0;
      regs_table_len <= '0;
      regs_ring_base <= '0;
      regs_ring_size <= '0;
      regs_ring_consumer <= '0;
      regs_coalesce_count <= 16'd1;
      regs_coalesce_time <= '0;
      regs_flow_table_base <= '0;
      regs_flow_sweep_interval <= 32'(FLOW_SWEEP_INTERVAL_RESET);
      irq_enable <= '0;
    end else if (bus_write_fire && write_full) begin
      unique case (bus_write_addr)
        REG_CONTROL: begin
          regs_scan_enable <= bus_write_data[0];
          regs_fail_closed <= bus_write_data[1];
        end
        REG_IRQ_ENABLE: irq_enable <= bus_write_data[IRQ_BITS-1:0];
        // MAC-error drops are fixed, only classes 2 to 7 follow the register
        REG_CLASS_ACTION: begin
          regs_class_drop <= {1'b1, bus_write_data[7:2], 2'b00};
        end
        REG_OVERLOAD_THRESHOLD: regs_overload_threshold <= bus_write_data[CELL_W:0];
        REG_FLOW_SEED0: regs_flow_seed[0] <= bus_write_data;
        REG_FLOW_SEED1: regs_flow_seed[1] <= bus_write_data;
        REG_FLOW_SEED2: regs_flow_seed[2] <= bus_write_data;
        REG_FLOW_TIMEOUT: regs_flow_timeout <= bus_write_data;
        REG_TABLE_ADDR_LO: regs_table_addr[31:0] <= bus_write_data;
        REG_TABLE_ADDR_HI: regs_table_addr[63:32] <= bus_write_data;
        REG_TABLE_LEN: regs_table_len <= bus_write_data;
        REG_RING_BASE_LO: regs_ring_base[31:0] <= bus_write_data;
        REG_RING_BASE_HI: regs_ring_base[63:32] <= bus_write_data;
        REG_RING_SIZE: regs_ring_size <= bus_write_data[16:0];
        REG_RING_CONSUMER: regs_ring_consumer <= bus_write_data[15:0];
        REG_COALESCE_COUNT: regs_coalesce_count <= bus_write_data[15:0];
        REG_COALESCE_TIME: regs_coalesce_time <= bus_write_data;
        REG_FLOW_TABLE_BASE_LO: regs_flow_table_base[31:0] <= bus_write_data;
        REG_FLOW_TABLE_BASE_HI:
        regs_flow_table_base[DRAM_ADDR_W-1:32] <= bus_write_data[DRAM_ADDR_W-33:0];
        REG_FLOW_SWEEP_INTERVAL: regs_flow_sweep_interval <= bus_write_data;
        default: ;
      endcase
    end
  end

  // Command pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_table_start <= 1'b0;
      counter_clear <= 1'b0;
    end else begin
      regs_table_start <= bus_write_fire && write_full && (bus_write_addr == REG_TABLE_CTRL)
          && bus_write_data[0];
      counter_clear <= bus_write_fire && write_full && (bus_write_addr == REG_COUNTER_CLEAR)
          && bus_write_data[0];
    end
  end

  // Interrupt status, write one to clear; a new event wins over the clear
  logic [IRQ_BITS-1:0] irq_clear;
  assign irq_clear = (bus_write_fire && write_full && (bus_write_addr == REG_IRQ_STATUS)) ?
      bus_write_data[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status & irq_enable);
    end
  end

  // Counters
  logic [COUNTERS-1:0] counter_add_one;
  logic [31:0] counter_addend[COUNTERS];

  always_comb begin
    counter_add_one = counter_increment;
    for (int index = 0; index < COUNTERS; index++) begin
      counter_addend[index] = {31'd0, counter_add_one[index]};
    end
    counter_addend[CNT_UNRECORDED] = unrecorded_valid ? 32'(unrecorded_amount) : 32'd0;
    counter_addend[CNT_CARRY_MISMATCH] = 32'(carry_mismatch_amount);
    counter_addend[CNT_DROP_FLOW] = 32'(drop_flow_amount);
  end

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [32:0] counter_sum;

    assign counter_sum = {1'b0, counter_clear ? 32'd0 : counter_low[index]}
        + {1'b0, counter_addend[index]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_low[index]   <= '0;
        counter_carry[index] <= 1'b0;
        counter_high[index]  <= '0;
      end else begin
        counter_low[index]   <= counter_sum[31:0];
        counter_carry[index] <= counter_sum[32];
        if (counter_clear) begin
          counter_high[index] <= '0;
        end else if (counter_carry[index]) begin
          counter_high[index] <= counter_high[index] + 32'd1;
        end
      end
    end
  end

  // Scan profile input stage
  localparam int unsigned PROFILE_LEAVES = 1 << $clog2(SLICES);

  logic [SLICES-1:0] profile_valid_p1;
  logic [15:0] profile_value_p1[SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_valid_p1 <= '0;
    end else begin
      profile_valid_p1 <= profile_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (profile_valid[slice]) begin
        profile_value_p1[slice] <= profile_value[slice];
      end
    end
  end

  // Scan profile fold, a balanced tree over the slices cut into two stages
  // of two levels each. Slices that did not report enter as 0xFFFF for the
  // minimum and 0 for the maximum.
  localparam int unsigned PROFILE_GROUP = (PROFILE_LEAVES >= 4) ? 4 : PROFILE_LEAVES;
  localparam int unsigned PROFILE_GROUPS = PROFILE_LEAVES / PROFILE_GROUP;

  function automatic logic [15:0] smaller(input logic [15:0] left, input logic [15:0] right);
    return (right < left) ? right : left;
  endfunction

  function automatic logic [15:0] larger(input logic [15:0] left, input logic [15:0] right);
    return (right > left) ? right : left;
  endfunction

  logic [15:0] profile_min_leaf [PROFILE_LEAVES];
  logic [15:0] profile_max_leaf [PROFILE_LEAVES];
  logic [15:0] profile_min_group[PROFILE_GROUPS];
  logic [15:0] profile_max_group[PROFILE_GROUPS];

  always_comb begin
    for (int leaf = 0; leaf < PROFILE_LEAVES; leaf++) begin
      profile_min_leaf[leaf] = 16'hFFFF;
      profile_max_leaf[leaf] = 16'h0000;
      if (leaf < SLICES && profile_valid_p1[leaf]) begin
        profile_min_leaf[leaf] = profile_value_p1[leaf];
        profile_max_leaf[leaf] = profile_value_p1[leaf];
      end
    end
    for (int group = 0; group < PROFILE_GROUPS; group++) begin
      profile_min_group[group] = profile_min_leaf[PROFILE_GROUP*group];
      profile_max_group[group] = profile_max_leaf[PROFILE_GROUP*group];
      if (PROFILE_GROUP == 4) begin
        profile_min_group[group] = smaller(
          smaller(
            profile_min_leaf[4*group], profile_min_leaf[4*group+1]
          ),
          smaller(
            profile_min_leaf[4*group+2], profile_min_leaf[4*group+3])
        );
        profile_max_group[group] = larger(
          larger(
            profile_max_leaf[4*group], profile_max_leaf[4*group+1]
          ),
          larger(
            profile_max_leaf[4*group+2], profile_max_leaf[4*group+3])
        );
      end else if (PROFILE_GROUP == 2) begin
        profile_min_group[group] = smaller(profile_min_leaf[2*group], profile_min_leaf[2*group+1]);
        profile_max_group[group] = larger(profile_max_leaf[2*group], profile_max_leaf[2*group+1]);
      end
    end
  end

  logic profile_seen_p2;
  logic [15:0] profile_min_p2[PROFILE_GROUPS];
  logic [15:0] profile_max_p2[PROFILE_GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_seen_p2 <= 1'b0;
    end else begin
      profile_seen_p2 <= |profile_valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (|profile_valid_p1) begin
      profile_min_p2 <= profile_min_group;
      profile_max_p2 <= profile_max_group;
    end
  end

  logic [15:0] profile_min_fold;
  logic [15:0] profile_max_fold;

  always_comb begin
    profile_min_fold = profile_min_p2[0];
    profile_max_fold = profile_max_p2[0];
    for (int group = 1; group < PROFILE_GROUPS; group++) begin
      profile_min_fold = smaller(profile_min_fold, profile_min_p2[group]);
      profile_max_fold = larger(profile_max_fold, profile_max_p2[group]);
    end
  end

  logic profile_seen_p3;
  logic [15:0] profile_min_p3;
  logic [15:0] profile_max_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_seen_p3 <= 1'b0;
    end else begin
      profile_seen_p3 <= profile_seen_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (profile_seen_p2) begin
      profile_min_p3 <= profile_min_fold;
      profile_max_p3 <= profile_max_fold;
    end
  end

  // Smallest and largest overhead since clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_min <= 16'hFFFF;
      profile_max <= '0;
    end else if (counter_clear) begin
      profile_min <= 16'hFFFF;
      profile_max <= '0;
    end else if (profile_seen_p3) begin
      if (profile_min_p3 < profile_min) begin
        profile_min <= profile_min_p3;
      end
      if (profile_max_p3 > profile_max) begin
        profile_max <= profile_max_p3;
      end
    end
  end

  // Read mux
  logic [COUNTER_W-1:0] read_counter_index;
  logic read_counter_window;
  assign read_counter_window = (csr_araddr >= REG_COUNTER_BASE)
      && (csr_araddr < REG_COUNTER_BASE + CSR_ADDR_W'(8 * COUNTERS));
  assign read_counter_index = COUNTER_W'((csr_araddr - REG_COUNTER_BASE) >> 3);

  // Counter select as an explicit mux, so an index past the last counter
  // reads zero in simulation and in the netlist alike
  logic [31:0] read_counter_low;
  logic [31:0] read_counter_high;
  logic read_counter_carry;

  always_comb begin
    read_counter_low   = '0;
    read_counter_high  = '0;
    read_counter_carry = 1'b0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (read_counter_index == COUNTER_W'(index)) begin
        read_counter_low   = counter_low[index];
        read_counter_high  = counter_high[index];
        read_counter_carry = counter_carry[index];
      end
    end
  end

  always_comb begin
    bus_read_data = '0;
    if (read_counter_window) begin
      bus_read_data = csr_araddr[2] ? counter_high_latch : read_counter_low;
    end else begin
      unique case (csr_araddr)
        REG_ID: bus_read_data = BLOCK_ID;
        REG_CONFIG: bus_read_data = {8'd0, 8'(SIG_ID_W), CONFIG_ID, 8'(SLICES)};
        REG_CONTROL: bus_read_data = {30'd0, regs_fail_closed, regs_scan_enable};
        REG_STATUS: begin
          bus_read_data = {
            28'd0, status_load_busy, status_image_valid, status_active_epoch, status_ready
          };
        end
        REG_IRQ_STATUS: bus_read_data = 32'(irq_status);
        REG_IRQ_ENABLE: bus_read_data = 32'(irq_enable);
        REG_CLASS_ACTION: bus_read_data = {24'd0, regs_class_drop[7:2], 2'b00};
        REG_OVERLOAD_THRESHOLD: bus_read_data = 32'(regs_overload_threshold);
        REG_FLOW_SEED0: bus_read_data = regs_flow_seed[0];
        REG_FLOW_SEED1: bus_read_data = regs_flow_seed[1];
        REG_FLOW_SEED2: bus_read_data = regs_flow_seed[2];
        REG_FLOW_TIMEOUT: bus_read_data = regs_flow_timeout;
        REG_TABLE_ADDR_LO: bus_read_data = regs_table_addr[31:0];
        REG_TABLE_ADDR_HI: bus_read_data = regs_table_addr[63:32];
        REG_TABLE_LEN: bus_read_data = regs_table_len;
        REG_TABLE_STATUS: begin
          bus_read_data = {status_image_gen, 7'd0, status_load_busy, 4'd0, status_table_result};
        end
        REG_RING_BASE_LO: bus_read_data = regs_ring_base[31:0];
        REG_RING_BASE_HI: bus_read_data = regs_ring_base[63:32];
        REG_RING_SIZE: bus_read_data = 32'(regs_ring_size);
        REG_RING_PRODUCER: bus_read_data = 32'(status_ring_producer);
        REG_RING_CONSUMER: bus_read_data = 32'(regs_ring_consumer);
        REG_COALESCE_COUNT: bus_read_data = 32'(regs_coalesce_count);
        REG_COALESCE_TIME: bus_read_data = regs_coalesce_time;
        REG_SCAN_PROFILE: bus_read_data = {profile_max, profile_min};
        REG_FLOW_TABLE_BASE_LO: bus_read_data = regs_flow_table_base[31:0];
        REG_FLOW_TABLE_BASE_HI: bus_read_data = 32'(regs_flow_table_base[DRAM_ADDR_W-1:32]);
        REG_FLOW_SWEEP_INTERVAL: bus_read_data = regs_flow_sweep_interval;
        default: bus_read_data = '0;
      endcase
    end
  end

  // High word latch on a low-word read. The pending carry is added in the
  // next cycle, which is always before the bus can take the high-word read.
  logic [31:0] latch_high_raw;
  logic latch_carry;
  logic latch_add;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_high_raw <= '0;
      latch_carry <= 1'b0;
      latch_add <= 1'b0;
      counter_high_latch <= '0;
    end else begin
      latch_add <= bus_read_fire && read_counter_window && !csr_araddr[2];
      if (bus_read_fire && read_counter_window && !csr_araddr[2]) begin
        latch_high_raw <= read_counter_high;
        latch_carry <= read_counter_carry;
      end
      if (latch_add) begin
        counter_high_latch <= latch_high_raw + {31'd0, latch_carry};
      end
    end
  end

endmodule
