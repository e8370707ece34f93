// Register block test: reset values, read and write of every field, W1C
// interrupts, counter increments with carries into the high word, amounts
// from several sources in one cycle, clear, scan profile, and random register
// traffic against a model
module tb_regs;
  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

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
  logic [31:0] regs_flow_seed[3];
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

  logic status_ready = 1'b1;
  logic status_active_epoch = 1'b0;
  logic status_image_valid = 1'b0;
  logic status_load_busy = 1'b0;
  logic [3:0] status_table_result = 4'd0;
  logic [IMAGE_GEN_W-1:0] status_image_gen = '0;
  logic [15:0] status_ring_producer = '0;
  logic [IRQ_BITS-1:0] irq_event = '0;
  logic irq;
  logic [COUNTERS-1:0] counter_increment = '0;
  logic [SLICE_W:0] carry_mismatch_amount = '0;
  logic unrecorded_valid = 1'b0;
  logic [EVENT_COUNT_W+SLICE_W-1:0] unrecorded_amount = '0;
  logic [1:0] drop_flow_amount = '0;
  logic [SLICES-1:0] profile_valid = '0;
  logic [15:0] profile_value[SLICES];

  mgd_regs u_regs (.*);

  int errors = 0;
  int table_start_pulses = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WATCHDOG_CYCLES)) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    if (rst_n && regs_table_start) table_start_pulses <= table_start_pulses + 1;
  end

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      errors++;
      $error("%s: got 0x%0h, want 0x%0h", what, got, want);
    end
  endtask

  task automatic csr_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    @(negedge clk);
    csr_awaddr  = addr;
    csr_awvalid = 1'b1;
    csr_wdata   = data;
    csr_wstrb   = strb;
    csr_wvalid  = 1'b1;
    do @(posedge clk); while (!(csr_awready && csr_wready));
    @(negedge clk);
    csr_awvalid = 1'b0;
    csr_wvalid  = 1'b0;
    csr_bready  = 1'b1;
    while (!csr_bvalid) @(negedge clk);
    check("bresp", 64'(csr_bresp), 0);
    @(posedge clk);
    @(negedge clk);
    csr_bready = 1'b0;
  endtask

  task automatic csr_read(input logic [15:0] addr, output logic [31:0] data);
    @(negedge clk);
    csr_araddr  = addr;
    csr_arvalid = 1'b1;
    do @(posedge clk); while (!csr_arready);
    @(negedge clk);
    csr_arvalid = 1'b0;
    csr_rready  = 1'b1;
    while (!csr_rvalid) @(negedge clk);
    data = csr_rdata;
    check("rresp", 64'(csr_rresp), 0);
    @(posedge clk);
    @(negedge clk);
    csr_rready = 1'b0;
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    csr_read(addr, data);
    check($sformatf("reg 0x%03h", addr), 64'(data), 64'(want));
  endtask

  task automatic read_counter(input int index, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    csr_read(REG_COUNTER_BASE + 16'(8 * index), low);
    csr_read(REG_COUNTER_BASE + 16'(8 * index + 4), high);
    value = {high, low};
  endtask

  task automatic pulse_counter(input int index, input int times);
    repeat (times) begin
      @(negedge clk);
      counter_increment[index] = 1'b1;
      @(negedge clk);
      counter_increment[index] = 1'b0;
    end
  endtask

  // Register model for the random phase
  logic [31:0] model[logic [15:0]];

  function automatic logic [31:0] model_mask(input logic [15:0] addr);
    unique case (addr)
      REG_CONTROL: return 32'h3;
      REG_IRQ_ENABLE: return 32'hF;
      REG_CLASS_ACTION: return 32'hFC;
      REG_OVERLOAD_THRESHOLD: return 32'h3FFF;
      REG_RING_SIZE: return 32'h1FFFF;
      REG_RING_CONSUMER, REG_COALESCE_COUNT: return 32'hFFFF;
      REG_FLOW_SEED0, REG_FLOW_SEED1, REG_FLOW_SEED2, REG_FLOW_TIMEOUT, REG_TABLE_ADDR_LO,
      REG_TABLE_ADDR_HI, REG_TABLE_LEN, REG_RING_BASE_LO, REG_RING_BASE_HI,
      REG_COALESCE_TIME, REG_FLOW_TABLE_BASE_LO, REG_FLOW_SWEEP_INTERVAL:
      return 32'hFFFF_FFFF;
      REG_FLOW_TABLE_BASE_HI: return 32'hFF;
      default: return 32'h0;
    endcase
  endfunction

  // Fields with no reset value in the register map reset to 0
  localparam logic [15:0] ZERO_RESET[12] = '{
      REG_IRQ_ENABLE,
      REG_FLOW_TIMEOUT,
      REG_TABLE_ADDR_LO,
      REG_TABLE_ADDR_HI,
      REG_TABLE_LEN,
      REG_RING_BASE_LO,
      REG_RING_BASE_HI,
      REG_RING_SIZE,
      REG_RING_CONSUMER,
      REG_COALESCE_TIME,
      REG_FLOW_TABLE_BASE_LO,
      REG_FLOW_TABLE_BASE_HI
  };

  initial begin
    logic [31:0] data;
    logic [63:0] value;
    int random_ops;
    int seed;
    logic [15:0] writable[18];

    csr_awvalid = 1'b0;
    csr_wvalid  = 1'b0;
    csr_bready  = 1'b0;
    csr_arvalid = 1'b0;
    csr_rready  = 1'b0;
    csr_awaddr  = '0;
    csr_araddr  = '0;
    csr_wdata   = '0;
    csr_wstrb   = '0;
    for (int slice = 0; slice < SLICES; slice++) profile_value[slice] = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_ops=%d", random_ops)) random_ops = 0;
    void'($urandom(seed));

    // Ready stays low in reset, and a request offered then waits
    csr_arvalid = 1'b1;
    csr_araddr  = REG_ID;
    repeat (5) begin
      @(posedge clk);
      check("arready in reset", 64'(csr_arready), 0);
      check("awready in reset", 64'(csr_awready), 0);
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    // The request offered in the first cycle after reset is taken once ready rises
    for (int wait_cycles = 0; !csr_arready; wait_cycles++) begin
      if (wait_cycles > 4) $fatal(1, "read not accepted after reset");
      @(posedge clk);
    end
    @(negedge clk);
    csr_arvalid = 1'b0;
    csr_rready  = 1'b1;
    while (!csr_rvalid) @(negedge clk);
    check("ID in first cycle after reset", 64'(csr_rdata), 64'(BLOCK_ID));
    @(negedge clk);
    csr_rready = 1'b0;

    // Reset values
    expect_reg(REG_ID, BLOCK_ID);
    expect_reg(REG_CONFIG, {8'd0, 8'(SIG_ID_W), CONFIG_ID, 8'(SLICES)});
    expect_reg(REG_CONTROL, 32'h1);
    expect_reg(REG_CLASS_ACTION, 32'hE0);
    expect_reg(REG_OVERLOAD_THRESHOLD, 32'd7168);
    expect_reg(REG_COALESCE_COUNT, 32'd1);
    expect_reg(REG_FLOW_SWEEP_INTERVAL, 32'd64);
    expect_reg(REG_IRQ_STATUS, 32'd0);
    foreach (ZERO_RESET[index]) expect_reg(ZERO_RESET[index], 32'd0);
    expect_reg(REG_SCAN_PROFILE, 32'h0000_FFFF);
    expect_reg(16'h0FFC, 32'd0);
    check("class drop reset", 64'(regs_class_drop), 64'h1E0);

    // Status inputs
    status_active_epoch = 1'b1;
    status_image_valid = 1'b1;
    status_table_result = 4'd5;
    status_image_gen = 16'hBEEF;
    status_load_busy = 1'b1;
    expect_reg(REG_STATUS, 32'hF);
    expect_reg(REG_TABLE_STATUS, 32'hBEEF_0105);

    // Flow seeds reset to different values
    expect_reg(REG_FLOW_SEED0, 32'h9E37_79B9);
    expect_reg(REG_FLOW_SEED1, 32'h85EB_CA6B);
    expect_reg(REG_FLOW_SEED2, 32'hC2B2_AE35);

    // Partial writes are ignored
    csr_write(REG_FLOW_SEED0, 32'h1234_5678, 4'h3);
    expect_reg(REG_FLOW_SEED0, 32'h9E37_79B9);

    // Class action keeps MAC error fixed and classes 0 and 1 scanned
    csr_write(REG_CLASS_ACTION, 32'hFFFF_FFFF);
    expect_reg(REG_CLASS_ACTION, 32'hFC);
    check("class drop all", 64'(regs_class_drop), 64'h1FC);
    csr_write(REG_CLASS_ACTION, 32'h0);
    check("class drop none", 64'(regs_class_drop), 64'h100);

    // Table start pulse
    csr_write(REG_TABLE_ADDR_LO, 32'hAABB_CC00);
    csr_write(REG_TABLE_ADDR_HI, 32'h0000_0012);
    csr_write(REG_TABLE_LEN, 32'd4096);
    csr_write(REG_TABLE_CTRL, 32'h1);
    repeat (3) @(posedge clk);
    check("table start pulses", 64'(table_start_pulses), 1);
    check("table addr", regs_table_addr, 64'h12_AABB_CC00);
    check("table len", 64'(regs_table_len), 4096);

    // Interrupts: status, enable, level output and write one to clear
    @(negedge clk);
    irq_event = 4'b0110;
    @(negedge clk);
    irq_event = '0;
    expect_reg(REG_IRQ_STATUS, 32'h6);
    check("irq disabled", 64'(irq), 0);
    csr_write(REG_IRQ_ENABLE, 32'h4);
    repeat (2) @(posedge clk);
    check("irq enabled", 64'(irq), 1);
    csr_write(REG_IRQ_STATUS, 32'h4);
    expect_reg(REG_IRQ_STATUS, 32'h2);
    repeat (2) @(posedge clk);
    check("irq after clear", 64'(irq), 0);

    // Counters
    pulse_counter(CNT_CLASS + 3, 17);
    pulse_counter(CNT_STAT_GROUP + 31, 2);
    repeat (3) @(posedge clk);
    read_counter(CNT_CLASS + 3, value);
    check("class counter", value, 17);
    read_counter(CNT_STAT_GROUP + 31, value);
    check("group counter", value, 2);
    read_counter(CNT_RX_PORT, value);
    check("idle counter", value, 0);

    // Large additions cross into the high word
    for (int step = 0; step < 600; step++) begin
      @(negedge clk);
      unrecorded_valid  = 1'b1;
      unrecorded_amount = '1;
    end
    @(negedge clk);
    unrecorded_valid = 1'b0;
    repeat (3) @(posedge clk);
    read_counter(CNT_UNRECORDED, value);
    check("unrecorded counter", value, 64'(600) * 64'((1 << (EVENT_COUNT_W + SLICE_W)) - 1));

    // Carry mismatches arrive from several slices in one cycle
    for (int step = 0; step < 5; step++) begin
      @(negedge clk);
      carry_mismatch_amount = (SLICE_W + 1)'(SLICES);
    end
    @(negedge clk);
    carry_mismatch_amount = '0;
    repeat (3) @(posedge clk);
    read_counter(CNT_CARRY_MISMATCH, value);
    check("carry mismatch counter", value, 64'(5 * SLICES));

    // Drop-flow from the tracker and the release scheduler, alone and in one
    // cycle, and an increment bit on its index that must not count
    for (int step = 0; step < 7; step++) begin
      @(negedge clk);
      drop_flow_amount = (step % 3 == 0) ? 2'd2 : 2'd1;
      counter_increment[CNT_DROP_FLOW] = 1'b1;
    end
    @(negedge clk);
    drop_flow_amount = '0;
    counter_increment[CNT_DROP_FLOW] = 1'b0;
    repeat (3) @(posedge clk);
    read_counter(CNT_DROP_FLOW, value);
    check("drop-flow counter", value, 10);

    // Clear, with an increment in the same cycle
    @(negedge clk);
    csr_awaddr  = REG_COUNTER_CLEAR;
    csr_wdata   = 32'h1;
    csr_wstrb   = 4'hF;
    csr_awvalid = 1'b1;
    csr_wvalid  = 1'b1;
    do @(posedge clk); while (!csr_awready);
    @(negedge clk);
    csr_awvalid = 1'b0;
    csr_wvalid = 1'b0;
    counter_increment[CNT_CLASS+3] = 1'b1;
    @(negedge clk);
    counter_increment[CNT_CLASS+3] = 1'b0;
    csr_bready = 1'b1;
    @(negedge clk);
    csr_bready = 1'b0;
    read_counter(CNT_CLASS + 3, value);
    check("counter after clear", value, 1);
    read_counter(CNT_UNRECORDED, value);
    check("unrecorded after clear", value, 0);

    // Scan profile
    @(negedge clk);
    profile_valid = '0;
    profile_valid[0] = 1'b1;
    profile_value[0] = 16'd9;
    profile_valid[SLICES-1] = 1'b1;
    profile_value[SLICES-1] = 16'd7;
    @(negedge clk);
    profile_valid = '0;
    @(negedge clk);
    profile_valid[0] = 1'b1;
    profile_value[0] = 16'd12;
    @(negedge clk);
    profile_valid = '0;
    repeat (3) @(posedge clk);
    expect_reg(REG_SCAN_PROFILE, {16'd12, 16'd7});

    // Every slice reports in the same cycle, and in back-to-back cycles
    begin
      logic [15:0] want_min;
      logic [15:0] want_max;
      csr_write(REG_COUNTER_CLEAR, 32'h1);
      repeat (2) @(posedge clk);
      expect_reg(REG_SCAN_PROFILE, 32'h0000_FFFF);
      want_min = 16'hFFFF;
      want_max = 16'h0000;
      for (int round = 0; round < 40; round++) begin
        @(negedge clk);
        for (int slice = 0; slice < SLICES; slice++) begin
          profile_valid[slice] = ($urandom_range(0, 3) != 0);
          profile_value[slice] = 16'($urandom_range(100, 60000));
          if (profile_valid[slice]) begin
            if (profile_value[slice] < want_min) want_min = profile_value[slice];
            if (profile_value[slice] > want_max) want_max = profile_value[slice];
          end
        end
      end
      @(negedge clk);
      profile_valid = '0;
      repeat (5) @(posedge clk);
      expect_reg(REG_SCAN_PROFILE, {want_max, want_min});
      // One slice alone, at each end of the range
      @(negedge clk);
      profile_valid[SLICES-1] = 1'b1;
      profile_value[SLICES-1] = 16'd3;
      @(negedge clk);
      profile_valid[SLICES-1] = 1'b0;
      profile_valid[0] = 1'b1;
      profile_value[0] = 16'd65000;
      @(negedge clk);
      profile_valid = '0;
      repeat (5) @(posedge clk);
      expect_reg(REG_SCAN_PROFILE, {16'd65000, 16'd3});
      // Zero overhead from one slice while the others are idle
      csr_write(REG_COUNTER_CLEAR, 32'h1);
      @(negedge clk);
      profile_valid[SLICES/2] = 1'b1;
      profile_value[SLICES/2] = 16'd0;
      @(negedge clk);
      profile_valid = '0;
      repeat (5) @(posedge clk);
      expect_reg(REG_SCAN_PROFILE, 32'h0000_0000);
    end

    // Random traffic on the writable registers against the model
    writable = '{
        REG_CONTROL,
        REG_IRQ_ENABLE,
        REG_CLASS_ACTION,
        REG_OVERLOAD_THRESHOLD,
        REG_FLOW_SEED0,
        REG_FLOW_SEED1,
        REG_FLOW_SEED2,
        REG_FLOW_TIMEOUT,
        REG_TABLE_ADDR_LO,
        REG_TABLE_ADDR_HI,
        REG_TABLE_LEN,
        REG_RING_BASE_LO,
        REG_RING_SIZE,
        REG_RING_CONSUMER,
        REG_COALESCE_TIME,
        REG_FLOW_TABLE_BASE_LO,
        REG_FLOW_TABLE_BASE_HI,
        REG_FLOW_SWEEP_INTERVAL
    };
    foreach (writable[index]) begin
      csr_read(writable[index], data);
      model[writable[index]] = data;
    end
    for (int op = 0; op < random_ops; op++) begin
      logic [15:0] addr;
      logic [31:0] wdata;
      addr = writable[$urandom_range(0, 17)];
      if ($urandom_range(0, 1) == 1) begin
        wdata = $urandom();
        csr_write(addr, wdata);
        model[addr] = wdata & model_mask(addr);
      end else begin
        expect_reg(addr, model[addr]);
      end
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
