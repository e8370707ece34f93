// Top-level testbench of mgd_top

/* verilator lint_off WIDTHEXPAND */  // testbench bookkeeping zero-extends where int, longint and bus fields meet
module tb_top;
  import mgd_tb_pkg::*;

  localparam longint unsigned IMAGE_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned RING_BASE = 64'h0000_0002_0000_0000;
  localparam int unsigned RING_ENTRIES = 1024;
  localparam int unsigned RESET_SETTLE_CYCLES = 2;

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] REG_TABLE_ADDR_LO = 16'h030;
  localparam logic [15:0] REG_TABLE_ADDR_HI = 16'h034;
  localparam logic [15:0] REG_TABLE_LEN = 16'h038;
  localparam logic [15:0] REG_TABLE_CTRL = 16'h03C;
  localparam logic [15:0] REG_TABLE_STATUS = 16'h040;
  localparam logic [15:0] REG_RING_BASE_LO = 16'h050;
  localparam logic [15:0] REG_RING_BASE_HI = 16'h054;
  localparam logic [15:0] REG_RING_SIZE = 16'h058;
  localparam logic [15:0] REG_RING_PRODUCER = 16'h05C;
  localparam logic [15:0] REG_RING_CONSUMER = 16'h060;
  localparam logic [15:0] REG_SCAN_PROFILE = 16'h080;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  logic [63:0] time_ns;
  logic irq;
  initial begin
    #2;
    forever #1 clk = ~clk;
  end
  always @(negedge clk) begin
    tb_cycle <= tb_cycle + 1;
    time_ns  <= cycle_time_ns(tb_cycle + 1);
  end

  mgd_axis_if #(
      .DATA_W(DATA_W),
      .USER_W(3)
  ) ingress (
      .clk(clk)
  );
  mgd_axis_if #(
      .DATA_W(DATA_W),
      .USER_W(4)
  ) egress (
      .clk(clk)
  );
  mgd_axi_if #(
      .DATA_W(256),
      .ADDR_W(40),
      .ID_W  (5)
  ) dram (
      .clk(clk)
  );
  mgd_axi_if #(
      .DATA_W(128),
      .ADDR_W(64),
      .ID_W  (4)
  ) host (
      .clk(clk)
  );
  mgd_axil_if #(
      .ADDR_W(16),
      .DATA_W(32)
  ) csr (
      .clk(clk)
  );

  mgd_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_ns       (time_ns),
      .irq           (irq),
      .ingress_tdata (ingress.tdata),
      .ingress_tkeep (ingress.tkeep),
      .ingress_tlast (ingress.tlast),
      .ingress_tuser (ingress.tuser),
      .ingress_tvalid(ingress.tvalid),
      .ingress_tready(ingress.tready),
      .egress_tdata  (egress.tdata),
      .egress_tkeep  (egress.tkeep),
      .egress_tlast  (egress.tlast),
      .egress_tuser  (egress.tuser),
      .egress_tvalid (egress.tvalid),
      .egress_tready (egress.tready),
      .dram_awid     (dram.awid),
      .dram_awaddr   (dram.awaddr),
      .dram_awlen    (dram.awlen),
      .dram_awsize   (dram.awsize),
      .dram_awburst  (dram.awburst),
      .dram_awvalid  (dram.awvalid),
      .dram_awready  (dram.awready),
      .dram_wdata    (dram.wdata),
      .dram_wstrb    (dram.wstrb),
      .dram_wlast    (dram.wlast),
      .dram_wvalid   (dram.wvalid),
      .dram_wready   (dram.wready),
      .dram_bid      (dram.bid),
      .dram_bresp    (dram.bresp),
      .dram_bvalid   (dram.bvalid),
      .dram_bready   (dram.bready),
      .dram_arid     (dram.arid),
      .dram_araddr   (dram.araddr),
      .dram_arlen    (dram.arlen),
      .dram_arsize   (dram.arsize),
      .dram_arburst  (dram.arburst),
      .dram_arvalid  (dram.arvalid),
      .dram_arready  (dram.arready),
      .dram_rid      (dram.rid),
      .dram_rdata    (dram.rdata),
      .dram_rresp    (dram.rresp),
      .dram_rlast    (dram.rlast),
      .dram_rvalid   (dram.rvalid),
      .dram_rready   (dram.rready),
      .host_awid     (host.awid),
      .host_awaddr   (host.awaddr),
      .host_awlen    (host.awlen),
      .host_awsize   (host.awsize),
      .host_awburst  (host.awburst),
      .host_awvalid  (host.awvalid),
      .host_awready  (host.awready),
      .host_wdata    (host.wdata),
      .host_wstrb    (host.wstrb),
      .host_wlast    (host.wlast),
      .host_wvalid   (host.wvalid),
      .host_wready   (host.wready),
      .host_bid      (host.bid),
      .host_bresp    (host.bresp),
      .host_bvalid   (host.bvalid),
      .host_bready   (host.bready),
      .host_arid     (host.arid),
      .host_araddr   (host.araddr),
      .host_arlen    (host.arlen),
      .host_arsize   (host.arsize),
      .host_arburst  (host.arburst),
      .host_arvalid  (host.arvalid),
      .host_arready  (host.arready),
      .host_rid      (host.rid),
      .host_rdata    (host.rdata),
      .host_rresp    (host.rresp),
      .host_rlast    (host.rlast),
      .host_rvalid   (host.rvalid),
      .host_rready   (host.rready),
      .csr_awaddr    (csr.awaddr),
      .csr_awvalid   (csr.awvalid),
      .csr_awready   (csr.awready),
      .csr_wdata     (csr.wdata),
      .csr_wstrb     (csr.wstrb),
      .csr_wvalid    (csr.wvalid),
      .csr_wready    (csr.wready),
      .csr_bresp     (csr.bresp),
      .csr_bvalid    (csr.bvalid),
      .csr_bready    (csr.bready),
      .csr_araddr    (csr.araddr),
      .csr_arvalid   (csr.arvalid),
      .csr_arready   (csr.arready),
      .csr_rdata     (csr.rdata),
      .csr_rresp     (csr.rresp),
      .csr_rvalid    (csr.rvalid),
      .csr_rready    (csr.rready)
  );

  tb_mac_source source;
  tb_mac_sink sink;
  tb_scoreboard scoreboard;
  tb_axi_mem #(256, 40, 5) dram_model;
  tb_axi_mem #(128, 64, 4) host_model;
  tb_axil_master registers;
  tb_packet frames[$];

  string case_name;
  string signatures;
  int unsigned seed = 1;
  longint watchdog_cycles = 3_000_000;
  longint reset_at = -1;
  int failures;
  int alert_errors;
  int alerts_seen;
  int unsigned ring_consumer;
  longint reset_released = -1;
  int image_generation;

  function automatic void fail(string text);
    failures++;
    $display("FAIL: %s", text);
  endfunction

  // Cycle watchdog
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    wait (tb_cycle > watchdog_cycles);
    $fatal(1, "watchdog: no finish within %0d cycles", watchdog_cycles);
  end

  // No port takes or offers a transfer while the block is in reset or settling after it
  always @(posedge clk) begin
    if (tb_cycle > 0 &&
        (!rst_n || (reset_released >= 0 && tb_cycle < reset_released + RESET_SETTLE_CYCLES))) begin
      if (ingress.tready || egress.tvalid || dram.arvalid || dram.awvalid || dram.wvalid ||
          dram.rready || dram.bready || host.arvalid || host.awvalid || host.wvalid ||
          host.rready || host.bready || csr.awready || csr.wready || csr.arready || csr.bvalid ||
          csr.rvalid)
        fail($sformatf("a ready or valid output is high in reset at cycle %0d", tb_cycle));
    end
  end

  // Table image, compiled by the reference model when the build has none yet
  task automatic load_image_file(string sigs, output int unsigned length);
    string geometry = (mgd_pkg::CONFIG_ID == 8'h01) ? "pnr" : "full";
    string path = {"build/images/", geometry, "_", sigs, ".bin"};
    int fd;
    longint unsigned address = IMAGE_BASE;
    logic [127:0] word;
    int count = 0;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      string command = {
        "python3 dv/ref/mgd_ref/expect.py --geometry ", geometry, " --image dv/tests/cases/", sigs,
        ".sigs ", path
      };
      if ($system(command) != 0) $fatal(1, "could not write the table image: %s", command);
      fd = $fopen(path, "rb");
      if (fd == 0) $fatal(1, "no table image at %s", path);
    end
    word = '0;
    forever begin
      int c = $fgetc(fd);
      if (c < 0) break;
      word[8*(count%16)+:8] = 8'(c);
      count++;
      if (count % 16 == 0) begin
        host_model.write_word(address, word);
        address += 16;
        word = '0;
      end
    end
    $fclose(fd);
    if (count == 0 || count % 16 != 0) $fatal(1, "%s holds %0d bytes", path, count);
    length = count;
  endtask

  task automatic start_table_load(int unsigned length);
    logic [31:0] status;
    int unsigned waited = 0;
    registers.write(REG_TABLE_ADDR_LO, IMAGE_BASE[31:0]);
    registers.write(REG_TABLE_ADDR_HI, IMAGE_BASE[63:32]);
    registers.write(REG_TABLE_LEN, length);
    registers.write(REG_TABLE_CTRL, 32'h1);
    do begin
      repeat (200) @(posedge clk);
      registers.read(REG_TABLE_STATUS, status);
      waited += 200;
    end while (status[8] && waited < 2_000_000);
    image_generation++;
    if (status[3:0] != 4'd1)
      fail($sformatf("table load result %0d, expected 1 (good image)", status[3:0]));
    if (status[31:16] != image_generation)
      fail($sformatf("image generation %0d after %0d loads", status[31:16], image_generation));
  endtask

  task automatic configure_ring();
    registers.write(REG_RING_BASE_LO, RING_BASE[31:0]);
    registers.write(REG_RING_BASE_HI, RING_BASE[63:32]);
    registers.write(REG_RING_CONSUMER, 0);
    registers.write(REG_RING_SIZE, RING_ENTRIES);
    registers.write(REG_IRQ_ENABLE, 32'h4);
    ring_consumer = 0;
  endtask

  // Alert ring, drained the way software would; each record is checked when the
  // producer index says it is there, so a record published early reads stale
  function automatic int frame_at_time(longint unsigned stamp);
    foreach (frames[i])
    if (frames[i].first_in_cycle >= 0 && frames[i].ingress_time_ns == stamp) return i;
    return -1;
  endfunction

  task automatic drain_alerts();
    logic [31:0] producer;
    registers.read(REG_RING_PRODUCER, producer);
    while (ring_consumer != producer) begin
      byte unsigned record[128];
      longint unsigned stamp = 0;
      longint unsigned entry = RING_BASE + 64 * (ring_consumer % RING_ENTRIES);
      longint unsigned second = RING_BASE + 64 * ((ring_consumer + 1) % RING_ENTRIES);
      int index;
      for (int b = 0; b < 64; b++) record[b] = host_model.read_byte(entry + b);
      for (int b = 0; b < 64; b++) record[64+b] = host_model.read_byte(second + b);
      for (int b = 0; b < 8; b++) stamp |= longint'(record[40+b]) << (8 * b);
      index = frame_at_time(stamp);
      alerts_seen++;
      if (index < 0 || !scoreboard.expected_alert.exists(index)) begin
        alert_errors++;
        fail($sformatf(
             "alert record with timestamp %0d belongs to no frame expected to alert", stamp));
      end else begin
        string expected = scoreboard.expected_alert[index];
        for (int b = 0; b < 128; b++) begin
          byte unsigned want;
          if (b >= 40 && b < 48) continue;
          void'($sscanf(expected.substr(2 * b, 2 * b + 1), "%h", want));
          if (record[b] != want) begin
            alert_errors++;
            fail($sformatf(
                 "alert of frame %0d byte %0d is %h, expected %h", index, b, record[b], want));
            break;
          end
        end
        scoreboard.expected_alert.delete(index);
      end
      ring_consumer = (ring_consumer + 2) % RING_ENTRIES;
      registers.write(REG_RING_CONSUMER, ring_consumer);
    end
  endtask

  task automatic check_counters();
    foreach (scoreboard.expected_counter[index]) begin
      longint unsigned value;
      registers.read_counter(index, value);
      if (value != scoreboard.expected_counter[index])
        fail($sformatf(
             "counter %0d is %0d, expected %0d", index, value, scoreboard.expected_counter[index]));
    end
  endtask

  // Scan cycles less ceil(L / 4) must be one constant for every scanned packet
  task automatic check_scan_profile();
    logic [31:0] profile;
    registers.read(REG_SCAN_PROFILE, profile);
    $display("scan profile: fixed part %0d to %0d cycles", profile[15:0], profile[31:16]);
    if (profile[15:0] != 16'hffff && profile[15:0] != profile[31:16])
      fail($sformatf(
           "scan cycles vary beyond ceil(L / 4): %0d to %0d", profile[15:0], profile[31:16]));
  endtask

  task automatic assert_reset();
    @(negedge clk);
    rst_n = 1'b0;
    source.flush();
    sink.flush();
    dram_model.flush();
    host_model.flush();
    registers.idle_bus();
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    reset_released = tb_cycle + 1;
  endtask

  task automatic run_traffic(longint quiet_limit);
    longint quiet_since = tb_cycle;
    while (1) begin
      repeat (100) @(posedge clk);
      drain_alerts();
      if (!source.finished() || scoreboard.outstanding() > 0) quiet_since = tb_cycle;
      if (tb_cycle - quiet_since > quiet_limit) break;
      if (reset_at >= 0 && tb_cycle >= reset_at) break;
    end
  endtask

  initial begin
    int unsigned value;
    int unsigned image_length;
    logic [31:0] id;
    string pcap, side, expected;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", case_name)) case_name = "headers";
    if (!$value$plusargs("sigs=%s", signatures)) signatures = "corner";
    void'($value$plusargs("reset_at=%d", reset_at));
    pcap = {"dv/tests/cases/", case_name, ".pcap"};
    side = {"dv/tests/cases/", case_name, ".ingress.txt"};
    expected = {"dv/tests/cases/", case_name, ".expect"};

    tb_cycle = 0;
    time_ns = '0;
    tb_pcap::load(pcap, side, frames);
    scoreboard = new("scoreboard");
    scoreboard.set_ingress(frames);
    scoreboard.load_expectations(expected);
    source = new("source", ingress);
    source.scoreboard = scoreboard;
    sink = new("sink", egress, scoreboard);
    dram_model = new("dram", dram);
    host_model = new("host", host);
    registers = new("csr", csr);
    if ($value$plusargs("rate=%d", value)) source.rate_percent = value;
    if ($value$plusargs("sink_ready=%d", value)) sink.ready_percent = value;
    sink.bursty = $test$plusargs("bursty");
    if ($value$plusargs("dram_latency=%d", value)) dram_model.read_latency = value;
    dram_model.write_latency = dram_model.read_latency;
    dram_model.write_response_delay = 40;
    host_model.read_latency = 200;
    host_model.write_latency = 100;
    host_model.write_response_delay = 200;
    host_model.reorder = 0;
    registers.idle_bus();

    // Random start state is only cleared by the first clock edge in reset, so
    // the bus monitors start after it
    @(posedge clk);
    @(negedge clk);
    fork
      source.run();
      sink.run();
      dram_model.run();
      host_model.run();
    join_none

    load_image_file(signatures, image_length);
    repeat (8) @(posedge clk);
    release_reset();

    registers.read(REG_ID, id);
    if (id != 32'h4D474401) fail($sformatf("ID reads %h", id));
    configure_ring();
    start_table_load(image_length);

    source.start(frames);
    run_traffic(20000);

    // Reset in mid-traffic. Every port is offered a transfer in the first cycle after it:
    // an ARP frame on ingress, a register write and read, and the memory models' ready.
    if (reset_at >= 0) begin
      logic [31:0] status;
      tb_packet probe[$];
      tb_pcap::load("dv/tests/cases/non_l4.pcap", "", probe);
      assert_reset();
      foreach (frames[i]) scoreboard.excuse(frames[i]);
      if (scoreboard.final_check() != 0) fail("frames that left before the reset were wrong");
      image_generation = 0;

      frames.delete();
      tb_pcap::load(pcap, side, frames);
      scoreboard = new("scoreboard after reset");
      scoreboard.set_ingress(frames);
      scoreboard.load_expectations(expected);
      void'(scoreboard.add_ingress(probe[0]));
      scoreboard.expect_frame(probe[0].index, probe[0].index, 4'h8);
      foreach (scoreboard.expected_counter[index])
      if (index == 0 || index == 4 || index == 14) scoreboard.expected_counter[index]++;
      source.scoreboard = scoreboard;
      sink.scoreboard   = scoreboard;

      repeat (14) @(negedge clk);
      source.start(probe, 1);
      dram_model.hold_ready(8);
      host_model.hold_ready(8);
      sink.hold_ready(8);
      repeat (2) @(negedge clk);
      release_reset();
      fork
        registers.write(REG_IRQ_ENABLE, 32'h4);
        registers.read(REG_STATUS, status);
      join
      while (!source.finished()) @(posedge clk);

      reset_at = -1;
      configure_ring();
      start_table_load(image_length);
      source.start(frames);
      run_traffic(20000);
    end

    drain_alerts();
    if (scoreboard.final_check() != 0) fail("egress differs from the reference model");
    if (scoreboard.expected_alert.num() != 0)
      fail($sformatf("%0d expected alert records never arrived", scoreboard.expected_alert.num()));
    if (source.lost.size() != 0)
      fail($sformatf("%0d frames lost at the MAC source", source.lost.size()));
    if (sink.protocol_errors + dram_model.errors + host_model.errors + registers.errors != 0)
      fail("bus protocol errors");
    check_counters();
    check_scan_profile();
    scoreboard.latency.print();
    $display("alerts: %0d records checked, %0d errors", alerts_seen, alert_errors);
    if ($value$plusargs("latency_target=%d", value)) begin
      longint measured;
      measured = scoreboard.latency.percentile(0.999);
      $display("latency target: p99.9 %0d cycles against %0d", measured, value);
      if (measured < 0 || measured > value)
        fail($sformatf("p99.9 latency %0d cycles misses the %0d-cycle target", measured, value));
    end

    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("TEST PASSED");
    $finish;
  end
endmodule
/* verilator lint_on WIDTHEXPAND */
