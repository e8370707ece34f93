// Top-level testbench of mgd_top

/* verilator lint_off WIDTHEXPAND */  // testbench bookkeeping zero-extends where int, longint and bus fields meet
module tb_top;
  import mgd_tb_pkg::*;

  localparam longint unsigned IMAGE_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned BAD_IMAGE_BASE = 64'h0000_0001_4000_0000;
  localparam longint unsigned RING_BASE = 64'h0000_0002_0000_0000;
  localparam int unsigned RESET_SETTLE_CYCLES = 2;

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CONTROL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] REG_OVERLOAD_THRESHOLD = 16'h01C;
  localparam logic [15:0] REG_FLOW_SEED0 = 16'h020;
  localparam logic [15:0] REG_FLOW_TIMEOUT = 16'h02C;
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
  localparam logic [15:0] REG_COALESCE_COUNT = 16'h064;
  localparam logic [15:0] REG_COALESCE_TIME = 16'h068;
  localparam logic [15:0] REG_SCAN_PROFILE = 16'h080;
  localparam logic [15:0] REG_FLOW_SWEEP_INTERVAL = 16'h098;
  localparam int unsigned COUNTER_FLOW_SWEEP_FREED = 50;

  // Counter indices of the scan, policy and alert accounting
  localparam int unsigned COUNTER_TX = 4;
  localparam int unsigned COUNTER_VERDICT = 21;
  localparam int unsigned COUNTER_OVERLOAD_FORWARD = 25;
  localparam int unsigned COUNTER_OVERLOAD_DROP = 26;
  localparam int unsigned COUNTER_ALERT_WRITTEN = 31;
  localparam int unsigned COUNTER_ALERT_DROPPED = 32;
  localparam int unsigned COUNTER_TCP_GAP = 34;
  localparam int unsigned COUNTER_TCP_RETRANSMIT = 35;
  localparam int unsigned COUNTER_TCP_OVERLAP = 36;
  localparam int unsigned COUNTER_UNRECORDED = 39;
  localparam int unsigned COUNTER_FLOW_WRITEBACKS = 49;
  localparam int unsigned COUNTER_TCP_INIT = 51;
  localparam int unsigned COUNTER_TCP_IN_ORDER = 52;
  localparam int unsigned COUNTER_ALERT_QUEUE_DROP = 54;
  localparam int unsigned COUNTER_FLOW_WRITE_ERRORS = 57;
  localparam int unsigned COUNTER_FLOW_AGED = 58;
  localparam int unsigned COUNTER_FLOW_LOOKUPS = 40;
  localparam int unsigned COUNTER_FLOW_OVERLOAD_FORWARD = 59;
  localparam int unsigned COUNTER_FLOW_OVERLOAD_DROP = 60;
  localparam int unsigned COUNTER_STAT_GROUP = 64;

  // Below this many cells in use at most four banks can be full, so neither the
  // 9,216-byte rule nor the three-bank rule can close ingress
  localparam longint TREADY_ROOM_CELLS = 4096;

  // Records given back by the table sweep wait in a free list of this many entries, and
  // the sweep frees nothing more while it is full
  localparam longint unsigned FLOW_FREE_LIST = 128;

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
    time_ns  <= time_at_cycle(tb_cycle + 1);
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
  string bad_image;
  string then_case;
  int unsigned seed = 1;
  longint watchdog_cycles = 3_000_000;
  longint reset_at = -1;
  int failures;
  int alert_errors;
  int alerts_seen;
  int unsigned ring_entries = 1024;
  int unsigned ring_consumer;
  bit ring_hold;
  longint reset_released = -1;
  int image_generation;
  int unsigned image_length;

  // Flow hash seeds, written after every reset as a driver would unless +reset_seeds
  // asks for the reset values. The nearly full index case places its flows on rows
  // under these values.
  localparam logic [31:0] FLOW_SEEDS[3] = '{32'h1234_5678, 32'h9ABC_DEF0, 32'h0F1E_2D3C};

  // Mid-traffic reset once this many frames are in, and the case that follows it
  int reset_after_frames = -1;
  int lost_before_reset;

  // Slice use and jumbo latency checks
  int min_handovers = -1;
  int min_returns = -1;
  longint latency_max = -1;

  // Steady state at line rate: the p99.9 latency of the last window of frames may not
  // exceed that of the first, so a backlog that grows through the run fails
  int steady_window = -1;

  // Fingerprint seed equal to the left-row seed, so that flows of one left row share a
  // fingerprint once three more hash bits agree
  bit equal_seeds;

  // One value written into all three seeds, which puts a flow's two rows and its
  // fingerprint on one hash
  bit one_seed;
  logic [31:0] one_seed_value;

  // Every register read back against its reset value after reset and again once the
  // index sweep has opened ingress
  bit register_reset_check;

  // Counter 58 read when this frame starts to arrive, and required to be nonzero
  int aged_before_frame = -1;
  bit aged_checked;

  // OVERLOAD_THRESHOLD written to 0 once every frame is in and the DRAM stall has begun,
  // so that only the tracker's head can shed; shed_min is the least it must shed
  bit shed_after_input;
  bit shed_started;
  longint shed_min = -1;

  // Idle period skipped on the time input once the frames up to idle_after have left,
  // with the frames behind them held at the source until then
  int idle_after = -1;
  longint unsigned idle_ns;
  int flow_timeout = -1;
  bit idle_skipped;

  // After the time jump the held frames wait until FLOW_SWEEP_FREED reaches the
  // model's count, so that the aging sweep and the table sweep have freed the idle
  // flows first, or for idle_cycles at most
  longint idle_cycles;
  longint idle_skipped_at = -1;
  longint idle_polled_at = -1;
  bit idle_released;
  int flow_sweep_interval = -1;

  // One frame let in alone while OVERLOAD_THRESHOLD is 0, once the frames before it have
  // left, and the reset value written back once it has left too
  localparam int unsigned OVERLOAD_THRESHOLD_RESET = 7168;
  int overload_frame = -1;
  int overload_step;
  longint overload_quiet_since = -1;

  // Cycles after reset for which the flow index sweep holds ingress closed
  int index_rows = -1;

  // DRAM responses held for dram_stall_cycles once this many frames are in
  int dram_stall_after_frames = -1;
  longint dram_stall_cycles = 2000;
  longint reset_after_stall = -1;
  bit dram_stall_started;
  bit require_pending_reads;

  // Packets that the overload policy may take instead of their scan, accounted for
  // exactly at the end (at least overload_min of them when given), and alert records
  // that may be dropped as counted
  bit account_policy;
  longint overload_min = -1;
  bit alerts_may_drop;
  int alerts_kept = -1;
  bit alerted_frames[int];
  int last_received;
  longint settle_cycles = 2000;

  // Host writes held off from the start of traffic until every frame has left, so
  // that release and egress are seen not to wait on the alert DMA
  bit host_hold_writes;
  bit host_released_after_egress;

  // Ingress ready low for three cycles or more only while the buffer may be short of
  // room. The cells in use are bounded from the ports by beats in less beats out, so a
  // dropped frame's cells count until the end.
  bit tready_room_check;
  bit ingress_in_frame;
  bit first_beat_last_cycle;
  longint beats_in;
  longint beats_out;
  int closed_run;
  int closed_without_room;
  longint first_closed_without_room = -1;
  longint longest_closed_run;

  // Policy settings, written after every reset
  bit flow_seeds;
  bit no_image;
  bit table_preload;
  bit fail_closed;
  int overload_threshold = -1;

  // Egress held off for a while once traffic starts, so packets stay in flight
  int sink_stall;
  int unsigned sink_ready_percent;

  // Epoch switch once a given frame is in, with the frames behind it held at the source.
  // With epoch_load_at the load starts once that earlier frame is in instead, so that the
  // frames up to epoch_switch_after are scanned while it runs.
  int epoch_switch_after = -1;
  int epoch_load_at = -1;
  bit epoch_switched;

  // Interrupt coalescing
  int unsigned coalesce_count;
  int unsigned coalesce_time;
  int unsigned irq_mark;
  int unsigned previous_producer;
  int unsigned mark_before_raise;
  longint waiting_since = -1;
  int coalesce_misses;
  int interrupts;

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

  always @(posedge clk) begin
    if (egress.tvalid && egress.tready) beats_out++;
    if (ingress.tvalid && ingress.tready) beats_in++;
    if (tready_room_check && rst_n && source != null && source.delivered > 0 &&
        ingress.tvalid && !ingress.tready && !first_beat_last_cycle &&
        beats_in - beats_out < TREADY_ROOM_CELLS) begin
      closed_run++;
      if (closed_run > longest_closed_run) longest_closed_run = closed_run;
      if (closed_run == 3) begin
        closed_without_room++;
        if (first_closed_without_room < 0) first_closed_without_room = tb_cycle;
      end
    end else begin
      closed_run = 0;
    end
    first_beat_last_cycle = ingress.tvalid && ingress.tready && !ingress_in_frame;
    if (ingress.tvalid && ingress.tready) ingress_in_frame = !ingress.tlast;
    if (!rst_n) begin
      ingress_in_frame = 0;
      beats_in = 0;
      beats_out = 0;
    end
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

  // The pcap of a case is named in its expectation file, so cases can share one
  function automatic string case_pcap(string expected, string fallback);
    int fd;
    string line, kind, name;
    fd = $fopen(expected, "r");
    if (fd == 0) $fatal(1, "cannot open expectation file %s", expected);
    name = fallback;
    while ($fgets(line, fd) > 0)
    if ($sscanf(line, "%s %s", kind, name) == 2 && kind == "pcap") break;
    else name = fallback;
    $fclose(fd);
    return name;
  endfunction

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

  task automatic run_table_load(longint unsigned address, int unsigned length,
                                int unsigned expected_result);
    logic [31:0] status;
    int unsigned waited = 0;
    registers.write(REG_TABLE_ADDR_LO, address[31:0]);
    registers.write(REG_TABLE_ADDR_HI, address[63:32]);
    registers.write(REG_TABLE_LEN, length);
    registers.write(REG_TABLE_CTRL, 32'h1);
    do begin
      repeat (200) @(posedge clk);
      registers.read(REG_TABLE_STATUS, status);
      waited += 200;
    end while (status[8] && waited < 2_000_000);
    if (expected_result == 1) image_generation++;
    if (status[3:0] != expected_result[3:0])
      fail($sformatf("table load result %0d, expected %0d", status[3:0], expected_result));
    if (status[31:16] != image_generation)
      fail($sformatf("image generation %0d after %0d good loads", status[31:16], image_generation));
  endtask

  task automatic start_table_load(int unsigned length);
    run_table_load(IMAGE_BASE, length, 1);
  endtask

  // Preload of the image into the idle epoch of every slice, with the table manager
  // left in the last settle cycle of a good load, so that the switch, the result,
  // the generation and the done interrupt come from the design as after a real load
  task automatic preload_table(int unsigned length);
`ifdef MGD_TB_PRELOAD
    logic [31:0] status;
    tb_table_preload_pkg::image = new[length / 16];
    foreach (tb_table_preload_pkg::image[w])
    tb_table_preload_pkg::image[w] = host_model.read_word(IMAGE_BASE + 16 * w);
    registers.write(REG_TABLE_ADDR_LO, IMAGE_BASE[31:0]);
    registers.write(REG_TABLE_ADDR_HI, IMAGE_BASE[63:32]);
    registers.write(REG_TABLE_LEN, length);
    @(negedge clk);
    tb_table_preload_pkg::preload(!dut.u_table_manager.active_epoch);
    repeat (8) @(posedge clk);
    registers.read(REG_TABLE_STATUS, status);
    image_generation++;
    if (status[8] || status[3:0] != 4'd1 || status[31:16] != image_generation)
      fail($sformatf("TABLE_STATUS %h after the preload", status));

    // A load over the host port outlasts the sweeps after reset, so traffic waits
    // for STATUS.ready here as it would behind a real load
    do begin
      repeat (100) @(posedge clk);
      registers.read(REG_STATUS, status);
    end while (!status[0] && tb_cycle - reset_released < 1_000_000);
    if (!status[0]) fail("STATUS.ready still low 1,000,000 cycles after reset");
    $display("STATUS.ready %0d cycles after reset", tb_cycle - reset_released);
`else
    $fatal(1, "+table_preload needs a build with MGD_TB_PRELOAD and its bound helpers");
`endif
  endtask

  // A bad copy of the loaded image must leave the active epoch in use, record its cause
  // and raise the load-error interrupt
  task automatic check_bad_image(string kind, int unsigned length);
    int unsigned words = length / 16;
    int unsigned table_len = length;
    int unsigned expected_result;
    logic [31:0] status_before, status_after, irq_status;
    logic [127:0] word;
    for (int unsigned w = 0; w < words; w++)
    host_model.write_word(BAD_IMAGE_BASE + 16 * w, host_model.read_word(IMAGE_BASE + 16 * w));
    if (kind == "header") begin
      word = host_model.read_word(BAD_IMAGE_BASE);
      word[7:0] = word[7:0] ^ 8'h01;
      host_model.write_word(BAD_IMAGE_BASE, word);
      expected_result = 2;
    end else if (kind == "length") begin
      table_len = length - 16;
      expected_result = 4;
    end else if (kind == "crc") begin
      word = host_model.read_word(BAD_IMAGE_BASE + 16 * (words / 2));
      word[64] = !word[64];
      host_model.write_word(BAD_IMAGE_BASE + 16 * (words / 2), word);
      expected_result = 5;
    end else begin
      $fatal(1, "unknown bad image kind %s", kind);
    end

    registers.read(REG_STATUS, status_before);
    registers.write(REG_IRQ_ENABLE, 32'h6);
    run_table_load(BAD_IMAGE_BASE, table_len, expected_result);
    registers.read(REG_STATUS, status_after);
    if (status_after[2:1] != status_before[2:1])
      fail($sformatf("bad image moved STATUS from %h to %h", status_before[2:0], status_after[2:0]));
    registers.read(REG_IRQ_STATUS, irq_status);
    if (!irq_status[1]) fail("no load-error interrupt status after a bad image");
    if (!irq) fail("irq low with the load error pending and enabled");
    registers.write(REG_IRQ_STATUS, 32'h2);
    registers.read(REG_IRQ_STATUS, irq_status);
    if (irq_status[1]) fail("load-error status did not clear on a write of one");
    registers.write(REG_IRQ_ENABLE, 32'h4);
    $display("bad image (%s): result %0d, active epoch kept", kind, expected_result);
  endtask

  task automatic apply_settings();
    if (one_seed)
      foreach (FLOW_SEEDS[i]) registers.write(REG_FLOW_SEED0 + 16'(4 * i), one_seed_value);
    else if (flow_seeds)
      foreach (FLOW_SEEDS[i])
      registers.write(REG_FLOW_SEED0 + 16'(4 * i), equal_seeds && i == 2 ? FLOW_SEEDS[0] : FLOW_SEEDS[i]);
    if (flow_timeout >= 0) registers.write(REG_FLOW_TIMEOUT, flow_timeout);
    if (flow_sweep_interval >= 0) registers.write(REG_FLOW_SWEEP_INTERVAL, flow_sweep_interval);
    if (fail_closed) registers.write(REG_CONTROL, 32'h3);
    if (overload_threshold >= 0) registers.write(REG_OVERLOAD_THRESHOLD, overload_threshold);
  endtask

  task automatic configure_ring();
    registers.write(REG_RING_BASE_LO, RING_BASE[31:0]);
    registers.write(REG_RING_BASE_HI, RING_BASE[63:32]);
    registers.write(REG_RING_CONSUMER, 0);
    registers.write(REG_RING_SIZE, ring_entries);
    if (coalesce_count != 0) registers.write(REG_COALESCE_COUNT, coalesce_count);
    if (coalesce_time != 0) registers.write(REG_COALESCE_TIME, coalesce_time);
    registers.write(REG_IRQ_ENABLE, 32'h4);
    ring_consumer = 0;
    irq_mark = 0;
    previous_producer = 0;
    mark_before_raise = 0;
    waiting_since = -1;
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
      longint unsigned entry = RING_BASE + 64 * (ring_consumer % ring_entries);
      longint unsigned second = RING_BASE + 64 * ((ring_consumer + 1) % ring_entries);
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
        alerted_frames[index] = 1;
      end
      ring_consumer = (ring_consumer + 2) % ring_entries;
      registers.write(REG_RING_CONSUMER, ring_consumer);
    end
  endtask

  // The alert interrupt at a poll. Whether the block counts records from the last raise
  // or from the last acknowledge, a raise needs COALESCE_COUNT records published since
  // the poll before the previous raise was seen, or a record older than COALESCE_TIME.
  // Records waiting past either limit for two polls must have raised it. A raise can
  // fall between our producer read and the acknowledge and be cleared unseen, so the
  // count limit allows four records more, as many as the host can take in that window.
  task automatic check_coalescing();
    logic [31:0] producer, irq_status;
    int unsigned since_ack, since_mark;
    registers.read(REG_RING_PRODUCER, producer);
    since_ack = ((producer - irq_mark) % ring_entries) / 2;
    since_mark = ((producer - mark_before_raise) % ring_entries) / 2;
    if (since_ack > 0 && waiting_since < 0) waiting_since = tb_cycle;
    registers.read(REG_IRQ_STATUS, irq_status);
    if (irq_status[2]) begin
      if (coalesce_time == 0 && since_mark < coalesce_count)
        fail($sformatf("alert interrupt after %0d records, COALESCE_COUNT is %0d", since_mark,
                       coalesce_count));
      if (since_mark == 0) fail("alert interrupt with no record published");
      interrupts++;
      mark_before_raise = previous_producer;
      registers.write(REG_IRQ_STATUS, 32'h4);
      irq_mark = producer;
      waiting_since = -1;
      coalesce_misses = 0;
    end else begin
      bit overdue = coalesce_count != 0 && since_ack >= coalesce_count + 4;
      if (coalesce_time != 0 && waiting_since >= 0 &&
          cycle_time_ns(tb_cycle - waiting_since) > coalesce_time + 1000)
        overdue = 1;
      coalesce_misses = overdue ? coalesce_misses + 1 : 0;
      if (coalesce_misses == 2)
        fail($sformatf("%0d records waiting for %0d cycles and no alert interrupt", since_ack,
                       tb_cycle - waiting_since));
    end
    previous_producer = producer;
  endtask

  task automatic check_counters();
    foreach (scoreboard.expected_counter[index]) begin
      longint unsigned value;
      registers.read_counter(index, value);
      if (value != scoreboard.expected_counter[index])
        fail($sformatf(
             "counter %0d is %0d, expected %0d", index, value, scoreboard.expected_counter[index]));
    end
    foreach (scoreboard.sum_value[i]) begin
      longint unsigned first, second;
      registers.read_counter(scoreboard.sum_first[i], first);
      registers.read_counter(scoreboard.sum_second[i], second);
      $display("counters %0d and %0d are %0d and %0d, expected to add up to %0d",
               scoreboard.sum_first[i], scoreboard.sum_second[i], first, second,
               scoreboard.sum_value[i]);
      if (first + second != scoreboard.sum_value[i])
        fail($sformatf("counters %0d and %0d add up to %0d, expected %0d", scoreboard.sum_first[i],
                       scoreboard.sum_second[i], first + second, scoreboard.sum_value[i]));
    end
    foreach (scoreboard.expected_low[index]) begin
      longint unsigned value;
      registers.read_counter(index, value);
      $display("counter %0d is %0d, expected %0d to %0d", index, value,
               scoreboard.expected_low[index], scoreboard.expected_high[index]);
      if (value < scoreboard.expected_low[index] || value > scoreboard.expected_high[index])
        fail($sformatf("counter %0d is %0d, expected %0d to %0d", index, value,
                       scoreboard.expected_low[index], scoreboard.expected_high[index]));
    end
  endtask

  // Flow tracker counters, shown for the cases that check only some of them
  task automatic show_flow_counters();
    string text = "";
    for (int index = 40; index <= 61; index++) begin
      longint unsigned value;
      registers.read_counter(index, value);
      text = {text, $sformatf(" %0d:%0d", index, value)};
    end
    $display("flow tracker counters:%s", text);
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

  // Reset values of the register map. Fields without a stated value reset to 0, and so
  // do unlisted addresses, write-only registers and every counter.
  function automatic logic [31:0] register_reset_value(logic [15:0] address, bit ready);
    case (address)
      16'h000: return 32'h4D47_4401;
`ifdef MGD_CFG_PNR
      16'h004: return 32'h000A_0102;
`else
      16'h004: return 32'h000D_000A;
`endif
      16'h008: return 32'h1;
      16'h00C: return 32'(ready);
      16'h018: return 32'hE0;
      16'h01C: return 32'd7168;
      16'h020: return 32'h9E37_79B9;
      16'h024: return 32'h85EB_CA6B;
      16'h028: return 32'hC2B2_AE35;
      16'h064: return 32'h1;
      16'h080: return 32'h0000_FFFF;
      16'h098: return 32'd64;
      default: return 32'h0;
    endcase
  endfunction

  task automatic check_register_pass(string when, bit ready);
    logic [31:0] value;
    logic [31:0] expected;
    int mismatches = 0;

    // STATUS first, while the index sweep still holds ingress closed
    registers.read(REG_STATUS, value);
    if (value != register_reset_value(REG_STATUS, ready)) begin
      fail($sformatf("%s: STATUS (0x00c) reads %h, reset value %h", when, value,
                     register_reset_value(REG_STATUS, ready)));
      mismatches++;
    end

    for (int address = 0; address <= 'h9C; address += 4) begin
      if (16'(address) == REG_STATUS) continue;
      registers.read(16'(address), value);
      expected = register_reset_value(16'(address), ready);
      if (value != expected) begin
        fail($sformatf("%s: register 0x%03h reads %h, reset value %h", when, address, value,
                       expected));
        mismatches++;
      end
    end

    for (int index = 0; index < 96; index++) begin
      longint unsigned count;
      registers.read_counter(index, count);
      if (count != 0) begin
        fail($sformatf("%s: counter %0d reads %0d after reset", when, index, count));
        mismatches++;
      end
    end
    $display("register reset values %s: %0d registers and 96 counters read, %0d mismatches",
             when, 'h9C / 4 + 1, mismatches);
  endtask

  task automatic check_register_resets();
    logic [31:0] status;
    longint unsigned waited = 0;

    check_register_pass("after reset", 1'b0);
    do begin
      registers.read(REG_STATUS, status);
      waited++;
    end while (!status[0] && waited < 100000);
    if (!status[0]) fail("STATUS.ready never set after reset");
    check_register_pass("after ingress opened", 1'b1);
  endtask

  task automatic assert_reset();
    @(negedge clk);
    rst_n = 1'b0;
    dram_model.end_stall();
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

  // Second table load once the chosen frame is in; the frames behind it wait at the source
  task automatic switch_epoch_when_due();
    int trigger = epoch_load_at >= 0 ? epoch_load_at : epoch_switch_after;
    if (epoch_switch_after < 0 || epoch_switched) return;
    if (frames[trigger].last_in_cycle < 0) return;
    epoch_switched = 1;
    $display("epoch switch: frame %0d in at cycle %0d, loading the image again",
             trigger, frames[trigger].last_in_cycle);
    start_table_load(image_length);
    $display("epoch switch: load done at cycle %0d, %0d frames in", tb_cycle, source.delivered);
    if (source.delivered != epoch_switch_after + 1)
      fail($sformatf("%0d frames in when the load ended, expected every frame up to %0d",
                     source.delivered, epoch_switch_after));
    source.hold_from = -1;
  endtask

  // Once everything before the idle period has left and gone quiet for a while, the time
  // input jumps ahead and the held frames go
  longint idle_quiet_since = -1;
  task automatic skip_idle_when_due();
    if (idle_after < 0 || idle_released) return;
    if (idle_skipped) begin
      longint unsigned freed;
      bit swept = 0;
      if (tb_cycle - idle_polled_at < 5000 && tb_cycle - idle_skipped_at < idle_cycles) return;
      idle_polled_at = tb_cycle;
      registers.read_counter(COUNTER_FLOW_SWEEP_FREED, freed);
      if (scoreboard.expected_counter.exists(COUNTER_FLOW_SWEEP_FREED))
        swept = freed >= scoreboard.expected_counter[COUNTER_FLOW_SWEEP_FREED];
      else if (scoreboard.expected_low.exists(COUNTER_FLOW_SWEEP_FREED))
        swept = freed >= scoreboard.expected_low[COUNTER_FLOW_SWEEP_FREED] ||
            freed >= FLOW_FREE_LIST;
      if (!swept && tb_cycle - idle_skipped_at < idle_cycles) return;
      $display("idle period: frames go on at cycle %0d, %0d cycles after the time jump, with %0d index entries freed by the table sweep",
               tb_cycle, tb_cycle - idle_skipped_at, freed);
      idle_released = 1;
      source.hold_from = -1;
      return;
    end
    if (frames[idle_after].last_in_cycle < 0 || scoreboard.outstanding(idle_after) > 0) begin
      idle_quiet_since = -1;
      return;
    end
    if (idle_quiet_since < 0) idle_quiet_since = tb_cycle;
    if (tb_cycle - idle_quiet_since < 2000) return;
    idle_skipped = 1;
    idle_skipped_at = tb_cycle;
    idle_polled_at = tb_cycle;
    time_skipped_ns += idle_ns;
    $display("idle period: time input moved on by %0d ns at cycle %0d", idle_ns, tb_cycle);
    if (idle_cycles == 0) begin
      idle_released = 1;
      source.hold_from = -1;
    end
  endtask

  task automatic overload_when_due();
    if (overload_frame < 0 || overload_step == 2) return;
    if (scoreboard.outstanding(overload_frame - 1 + overload_step) > 0) begin
      overload_quiet_since = -1;
      return;
    end
    if (overload_quiet_since < 0) overload_quiet_since = tb_cycle;
    if (tb_cycle - overload_quiet_since < 1000) return;
    overload_quiet_since = -1;
    if (overload_step == 0) begin
      registers.write(REG_OVERLOAD_THRESHOLD, 0);
      source.hold_from = overload_frame + 1;
    end else begin
      registers.write(REG_OVERLOAD_THRESHOLD, OVERLOAD_THRESHOLD_RESET);
      source.hold_from = -1;
    end
    $display("overload threshold %0d before frame %0d at cycle %0d",
             overload_step == 0 ? 0 : OVERLOAD_THRESHOLD_RESET, overload_frame + overload_step, tb_cycle);
    overload_step++;
  endtask

  // Traffic has settled once every frame and alert record the model expects is out and
  // neither memory model has a transfer open. Cases with a timer of their own, a held
  // ring or frames that a policy may drop wait for the whole quiet limit instead.
  function automatic bit traffic_settled();
    if (coalesce_count != 0 || coalesce_time != 0 || ring_hold || host_model.writes_held) return 0;
    if (idle_after >= 0 && !idle_released) return 0;
    if (epoch_switch_after >= 0 && !epoch_switched) return 0;
    if (scoreboard.policy_may_drop || alerts_may_drop || account_policy) return 0;
    return source.finished() && scoreboard.outstanding() == 0 &&
        scoreboard.expected_alert.num() == 0 && dram_model.outstanding() == 0 &&
        host_model.outstanding() == 0;
  endfunction

  // The quiet tail ends after settle_cycles of settled traffic, or after quiet_limit
  // cycles without a frame out, so that a hang still ends in the checks of close_case
  task automatic run_traffic(longint quiet_limit);
    longint quiet_since = tb_cycle;
    longint settled_since = -1;
    while (1) begin
      repeat (100) @(posedge clk);
      switch_epoch_when_due();
      skip_idle_when_due();
      overload_when_due();
      if (coalesce_count != 0 || coalesce_time != 0) check_coalescing();
      if (!ring_hold) drain_alerts();
      stall_dram_when_due();
      check_aged_when_due();
      shed_when_due();
      if (host_model.writes_held && source.finished() && scoreboard.outstanding() == 0 &&
          !scoreboard.policy_may_drop) begin
        host_model.writes_held = 0;
        host_released_after_egress = 1;
        $display("host writes let go at cycle %0d, with every frame out", tb_cycle);
      end
      // A frame that the policy may drop does not keep the run going, so a DRAM stall
      // must, or the run ends before the tracker gets its reads back
      if (!source.finished() || scoreboard.outstanding() > 0 && !scoreboard.policy_may_drop ||
          dram_model.stalled() || sink.received.size() != last_received)
        quiet_since = tb_cycle;
      last_received = sink.received.size();
      if (!traffic_settled() || quiet_since == tb_cycle) settled_since = -1;
      else if (settled_since < 0) settled_since = tb_cycle;
      if (settled_since >= 0 && tb_cycle - settled_since >= settle_cycles) begin
        $display("traffic settled at cycle %0d, %0d cycles after the last frame out",
                 tb_cycle, tb_cycle - quiet_since);
        break;
      end
      if (tb_cycle - quiet_since > quiet_limit) break;
      if (reset_at >= 0 && tb_cycle >= reset_at) break;
      if (reset_after_frames >= 0 && source.delivered >= reset_after_frames) break;
      if (reset_after_stall >= 0 && dram_stall_started &&
          tb_cycle >= dram_model.stall_from + reset_after_stall)
        break;
    end
  endtask

  task automatic check_aged_when_due();
    longint unsigned aged;
    if (aged_before_frame < 0 || aged_checked) return;
    if (frames[aged_before_frame].first_in_cycle < 0) return;
    aged_checked = 1;
    registers.read_counter(COUNTER_FLOW_AGED, aged);
    $display("frame %0d arriving at cycle %0d with %0d entries aged out of the cache",
             aged_before_frame, frames[aged_before_frame].first_in_cycle, aged);
    if (aged == 0) fail($sformatf("no cache entry aged out before frame %0d", aged_before_frame));
  endtask

  // The last frame still needs the parser and the scan policy after its last beat is
  // in, so the threshold falls only 1,000 cycles after the source has finished
  longint shed_input_done = -1;

  task automatic shed_when_due();
    if (!shed_after_input || shed_started || !source.finished() || !dram_model.stalled()) return;
    if (shed_input_done < 0) shed_input_done = tb_cycle;
    if (tb_cycle - shed_input_done < 1000) return;
    shed_started = 1;
    registers.write(REG_OVERLOAD_THRESHOLD, 0);
    $display("overload threshold 0 at cycle %0d, every frame in, %0d DRAM reads outstanding",
             tb_cycle, dram_model.reads_outstanding());
  endtask

  // Shedding after the last frame is in leaves nothing to the policy at arrival. A shed
  // lookup leaves untracked, so it is missing from counter 40.
  task automatic check_head_shedding();
    longint unsigned arrival_forward, arrival_drop, head_forward, head_drop, lookups;
    registers.read_counter(COUNTER_OVERLOAD_FORWARD, arrival_forward);
    registers.read_counter(COUNTER_OVERLOAD_DROP, arrival_drop);
    registers.read_counter(COUNTER_FLOW_OVERLOAD_FORWARD, head_forward);
    registers.read_counter(COUNTER_FLOW_OVERLOAD_DROP, head_drop);
    $display("shed at the tracker's head: counter 59 %0d, 60 %0d, at least %0d expected",
             head_forward, head_drop, shed_min);
    if (!shed_started) fail("the threshold was never lowered inside the DRAM stall");
    if (arrival_forward + arrival_drop != 0)
      fail($sformatf("counters 25 and 26 are %0d and %0d with every frame in before the threshold fell",
                     arrival_forward, arrival_drop));
    if (fail_closed ? head_forward != 0 : head_drop != 0)
      fail($sformatf("counters 59 and 60 are %0d and %0d with fail_closed %0d", head_forward,
                     head_drop, fail_closed));
    if (head_forward + head_drop < shed_min)
      fail($sformatf("%0d lookups shed at the tracker's head, at least %0d expected",
                     head_forward + head_drop, shed_min));
    if (scoreboard.expected_counter.exists(COUNTER_FLOW_LOOKUPS)) begin
      registers.read_counter(COUNTER_FLOW_LOOKUPS, lookups);
      // Counter 40 counts a shed lookup like any other
      if (lookups != scoreboard.expected_counter[COUNTER_FLOW_LOOKUPS])
        fail($sformatf("counter 40 is %0d with %0d lookups shed, the model has %0d lookups",
                       lookups, head_forward + head_drop,
                       scoreboard.expected_counter[COUNTER_FLOW_LOOKUPS]));
      scoreboard.expected_counter.delete(COUNTER_FLOW_LOOKUPS);
    end
  endtask

  // Nearest-rank p99.9 latency of the first and last windows of frames, by frame index
  task automatic check_steady_state();
    tb_stats first = new("first window");
    tb_stats last = new("last window");
    int count = frames.size();
    longint early, late;
    for (int i = 0; i < steady_window && i < count; i++)
    if (scoreboard.frame_latency.exists(i)) first.add(scoreboard.frame_latency[i]);
    for (int i = count - steady_window; i < count; i++)
    if (i >= 0 && scoreboard.frame_latency.exists(i)) last.add(scoreboard.frame_latency[i]);
    early = first.percentile(0.999);
    late = last.percentile(0.999);
    $display("steady state: p99.9 latency %0d cycles over the first %0d frames, %0d over the last %0d",
             early, first.samples.size(), late, last.samples.size());
    if (first.samples.size() != steady_window || last.samples.size() != steady_window)
      fail($sformatf("latency windows hold %0d and %0d frames, expected %0d each",
                     first.samples.size(), last.samples.size(), steady_window));
    else if (late > early)
      fail($sformatf("p99.9 latency grew from %0d to %0d cycles over the run", early, late));
  endtask

  task automatic stall_dram_when_due();
    if (dram_stall_after_frames < 0 || dram_stall_started) return;
    if (source.delivered < dram_stall_after_frames) return;
    dram_stall_started = 1;
    dram_model.stall_from = tb_cycle;
    dram_model.stall_cycles = dram_stall_cycles;
    $display("dram responses held from cycle %0d for %0d cycles, %0d frames in, %0d bursts outstanding",
             tb_cycle, dram_stall_cycles, source.delivered, dram_model.outstanding());
  endtask

  // Every packet with a scan verdict in the model either was scanned and got exactly
  // that verdict, or took the overload policy. The counters must agree with what
  // came out, and so must the alert counts.
  task automatic check_policy_accounting();
    longint unsigned value;
    longint unsigned verdicts[4];
    longint unsigned groups[32];
    longint unsigned tx[4];
    longint unsigned forwarded = 0, unrecorded = 0, scanned_tcp = 0, alerting = 0;
    longint unsigned unsure = 0, unsure_alerting = 0;
    longint unsigned forward_count, drop_count, flow_forward, flow_drop, tcp_cases = 0;
    verdicts = '{default: 0};
    groups = '{default: 0};
    tx = '{default: 0};
    foreach (scoreboard.ingress[i]) begin
      if (scoreboard.excused[i]) continue;
      if (scoreboard.matched[i]) tx[scoreboard.ingress[i].port]++;
      if (!scoreboard.verdict_action.exists(i)) continue;
      if (scoreboard.matched[i] && scoreboard.unscanned.exists(i)) begin
        forwarded++;
        if (alerted_frames.exists(i)) fail($sformatf("frame %0d left unscanned but alerted", i));
        continue;
      end
      if (!scoreboard.matched[i] && scoreboard.policy_may_drop) begin
        // Not out: an overload drop, or its own drop verdict. An alert record shows
        // that it was scanned.
        if (scoreboard.expect_egress[i]) continue;
        if (!alerted_frames.exists(i)) begin
          unsure++;
          continue;
        end
      end
      verdicts[scoreboard.verdict_action[i]]++;
      if (scoreboard.verdict_group[i] >= 0) groups[scoreboard.verdict_group[i]]++;
      unrecorded += scoreboard.verdict_unrecorded[i];
      if (scoreboard.verdict_action[i] != 0) alerting++;
      scanned_tcp++;
    end
    registers.read_counter(COUNTER_OVERLOAD_FORWARD, forward_count);
    registers.read_counter(COUNTER_OVERLOAD_DROP, drop_count);
    registers.read_counter(COUNTER_FLOW_OVERLOAD_FORWARD, flow_forward);
    registers.read_counter(COUNTER_FLOW_OVERLOAD_DROP, flow_drop);
    $display("overload policy: %0d forwarded unscanned, %0d dropped, %0d drops unresolved; counters 25 %0d, 26 %0d, 59 %0d, 60 %0d",
             forwarded, scoreboard.policy_drops, unsure, forward_count, drop_count, flow_forward,
             flow_drop);
    // Arrival (25, 26) and the tracker's head (59, 60) count apart
    forward_count += flow_forward;
    drop_count += flow_drop;
    if (overload_min >= 0 && forward_count + drop_count < overload_min)
      fail($sformatf("the overload policy took %0d packets, at least %0d expected",
                     forward_count + drop_count, overload_min));
    if (forward_count != forwarded)
      fail($sformatf("counters 25 and 59 sum to %0d, %0d packets left unscanned", forward_count,
                     forwarded));
    if (!scoreboard.policy_may_drop) begin
      if (drop_count != 0 || flow_drop != 0)
        fail($sformatf("overload drops counted (26 %0d, 60 %0d) with fail_closed clear",
                       drop_count, flow_drop));
    end else begin
      registers.read_counter(COUNTER_VERDICT + 2, value);
      if (forwarded != 0) fail($sformatf("%0d packets forwarded unscanned with fail_closed set",
                                         forwarded));
      if (drop_count + value != scoreboard.policy_drops + unsure + verdicts[2] ||
          drop_count < scoreboard.policy_drops)
        fail($sformatf("counters 26 and 60 (%0d) and 23 (%0d) do not account for %0d overload drops and %0d unresolved drops",
                       drop_count, value, scoreboard.policy_drops, unsure + verdicts[2]));
    end

    for (int action = 0; action < 4; action++) begin
      registers.read_counter(COUNTER_VERDICT + action, value);
      if (scoreboard.policy_may_drop && action == 2) continue;
      if (value != verdicts[action])
        fail($sformatf("counter %0d is %0d, %0d scanned packets had that verdict",
                       COUNTER_VERDICT + action, value, verdicts[action]));
    end
    for (int port = 0; port < 4; port++) begin
      registers.read_counter(COUNTER_TX + port, value);
      if (value != tx[port])
        fail($sformatf("counter %0d is %0d, %0d frames left on port %0d", COUNTER_TX + port,
                       value, tx[port], port));
    end
    foreach (groups[group]) begin
      registers.read_counter(COUNTER_STAT_GROUP + group, value);
      if (!scoreboard.policy_may_drop && value != groups[group])
        fail($sformatf("counter %0d is %0d, %0d scanned packets decided by group %0d",
                       COUNTER_STAT_GROUP + group, value, groups[group], group));
    end
    registers.read_counter(COUNTER_UNRECORDED, value);
    if (!scoreboard.policy_may_drop && value != unrecorded)
      fail($sformatf("counter 39 is %0d, expected %0d", value, unrecorded));
    begin
      int unsigned cases[5] = '{COUNTER_TCP_INIT, COUNTER_TCP_IN_ORDER, COUNTER_TCP_GAP,
                                COUNTER_TCP_OVERLAP, COUNTER_TCP_RETRANSMIT};
      foreach (cases[i]) begin
        registers.read_counter(cases[i], value);
        tcp_cases += value;
      end
    end
    if (tcp_cases < scanned_tcp || tcp_cases > scanned_tcp + unsure)
      fail($sformatf("%0d scanned TCP packets by the TCP case counters, %0d to %0d by egress",
                     tcp_cases, scanned_tcp, scanned_tcp + unsure));
    check_alert_accounting(alerting, unsure);
  endtask

  // Alert records written (31) or dropped (32, 54), against the scanned packets whose
  // verdict writes one
  task automatic check_alert_accounting(longint unsigned alerting, longint unsigned unsure = 0);
    longint unsigned written, dropped, queue_dropped;
    registers.read_counter(COUNTER_ALERT_WRITTEN, written);
    registers.read_counter(COUNTER_ALERT_DROPPED, dropped);
    registers.read_counter(COUNTER_ALERT_QUEUE_DROP, queue_dropped);
    $display("alert records: %0d to write, %0d written, %0d dropped on the ring, %0d on the queue, %0d read from the ring",
             alerting, written, dropped, queue_dropped, alerts_seen);
    if (written != alerts_seen)
      fail($sformatf("counter 31 is %0d, %0d records read from the ring", written, alerts_seen));
    if (written + dropped + queue_dropped < alerting ||
        written + dropped + queue_dropped > alerting + unsure)
      fail($sformatf("%0d alert records written or dropped, %0d scanned packets alert",
                     written + dropped + queue_dropped, alerting));
    if (alerts_kept >= 0 && (written != alerts_kept || dropped != 0))
      fail($sformatf("%0d records written and %0d dropped on the ring, expected %0d and 0",
                     written, dropped, alerts_kept));
  endtask

  // Cases too large to commit are written under build/cases/ before the run
  task automatic open_case(string name);
    string pcap, side, expected, folder = "dv/tests/cases/";
    int fd = $fopen({folder, name, ".expect"}, "r");
    if (fd == 0) folder = "build/cases/";
    else $fclose(fd);
    expected = {folder, name, ".expect"};
    pcap = case_pcap(expected, name);
    side = {folder, pcap, ".ingress.txt"};
    pcap = {folder, pcap, ".pcap"};
    frames.delete();
    tb_pcap::load(pcap, side, frames);
    scoreboard = new({"scoreboard ", name});
    scoreboard.set_ingress(frames);
    scoreboard.load_expectations(expected);
    if (source != null) source.scoreboard = scoreboard;
    if (sink != null) sink.scoreboard = scoreboard;
    alerts_seen = 0;
    alert_errors = 0;
    probe_slice_writes.delete();
    probe_unknown_writes = 0;
    probe_continued = 0;
    probe_handovers = 0;
    probe_follows = 0;
    probe_returns = 0;
  endtask

  // Which slice wrote each carry is only seen through the probe bound into the flow
  // tracker, so a case that asks about slices fails when the probe saw nothing
  task automatic check_slices();
    int writes = 0;
    string text = "";
    for (int slice = 0; slice < int'(mgd_pkg::SLICES); slice++) begin
      int count = probe_slice_writes.exists(slice) ? probe_slice_writes[slice] : 0;
      writes += count;
      text = {text, $sformatf(" %0d", count)};
    end
    $display("carry writes per slice:%s; %0d continued packets, %0d on another slice than the previous packet of their flow",
             text, probe_continued, probe_handovers);
    $display("on the same slice: %0d right behind their flow's previous packet, %0d behind another flow's",
             probe_follows, probe_returns);
    if ((min_handovers >= 0 || min_returns >= 0) && writes == 0)
      fail("the flow tracker probe saw no carry write, so slice use could not be checked");
    if (probe_unknown_writes != 0)
      fail($sformatf("%0d carry writes for packets the flow tracker never handed on",
                     probe_unknown_writes));
    if (min_handovers >= 0 && probe_handovers < min_handovers)
      fail($sformatf("%0d continued packets scanned on another slice, expected at least %0d",
                     probe_handovers, min_handovers));
    if (min_returns >= 0 && probe_returns < min_returns)
      fail($sformatf("%0d continued packets came back to their slice behind another flow, expected at least %0d",
                     probe_returns, min_returns));
  endtask

  // Checks at the end of a case, once its traffic has gone quiet
  task automatic close_case();
    int written = 0;
    drain_alerts();
    if (coalesce_count != 0 || coalesce_time != 0) begin
      repeat (100) @(posedge clk);
      check_coalescing();
      $display("alert interrupts: %0d", interrupts);
      if (alerts_seen > 0 && interrupts == 0) fail("alert records but no alert interrupt");
    end
    if (scoreboard.final_check() != 0) fail("egress differs from the reference model");
    if (scoreboard.expected_counter.exists(31)) written = int'(scoreboard.expected_counter[31]);
    if (ring_hold) begin
      if (alerts_seen != written)
        fail($sformatf("%0d alert records in a full ring, expected %0d", alerts_seen, written));
    end else if (scoreboard.expected_alert.num() != 0 && !account_policy && !alerts_may_drop) begin
      fail($sformatf("%0d expected alert records never arrived", scoreboard.expected_alert.num()));
    end
    if (account_policy) begin
      check_policy_accounting();
    end else if (alerts_may_drop) begin
      longint unsigned alerting = 0;
      foreach (scoreboard.verdict_action[i])
      if (scoreboard.verdict_action[i] != 0 && !scoreboard.excused[i]) alerting++;
      if (scoreboard.verdict_action.num() == 0) fail("no verdicts in the expectation to count alerts by");
      check_alert_accounting(alerting);
    end
    if (host_hold_writes && !host_released_after_egress)
      fail("frames were still in the block with host writes held, so egress waited on the alert DMA");
    if (dram_stall_after_frames >= 0) begin
      $display("dram stall: %0d cycles with responses waiting", dram_model.stalled_responses);
      if (!dram_stall_started) fail("the DRAM stall never started");
      else if (dram_model.stalled_responses == 0)
        fail("no DRAM response waited in the stall, so it tested nothing");
      if (dram_model.reads_outstanding() != 0)
        fail($sformatf("the run ended with %0d DRAM reads unanswered", dram_model.reads_outstanding()));
    end
    if (tready_room_check) begin
      $display("ingress ready low with fewer than %0d cells in use: %0d times, longest run %0d cycles",
               TREADY_ROOM_CELLS, closed_without_room, longest_closed_run);
      if (closed_without_room != 0)
        fail($sformatf("ingress ready low for 3 cycles or more at %0d with fewer than %0d cells in use",
                       first_closed_without_room, TREADY_ROOM_CELLS));
    end
    if (dram_model.write_error_percent == 100) begin
      longint unsigned writebacks, write_errors;
      longint taken_before, taken_after, in_flight;

      // The aging sweep goes on writing back, so the counters are held against the
      // error responses the DRAM model gave around the reads, and the write-backs
      // still without a response
      taken_before = dram_model.write_errors_taken;
      registers.read_counter(COUNTER_FLOW_WRITE_ERRORS, write_errors);
      taken_after = dram_model.write_errors_taken;
      in_flight = dram_model.writes_outstanding();
      registers.read_counter(COUNTER_FLOW_WRITEBACKS, writebacks);
      $display("write errors: %0d counted, %0d to %0d given by the DRAM model; %0d write-backs, %0d writes outstanding",
               write_errors, taken_before, taken_after, writebacks, in_flight);
      if (taken_after == 0 || write_errors + 2 < taken_before || write_errors > taken_after)
        fail($sformatf("%0d write errors counted, the DRAM model answered %0d to %0d with SLVERR",
                       write_errors, taken_before, taken_after));
      if (writebacks < write_errors || writebacks > write_errors + in_flight + 2)
        fail($sformatf("%0d write-backs against %0d write errors and %0d writes outstanding",
                       writebacks, write_errors, in_flight));
    end
    if (source.lost.size() + lost_before_reset != 0)
      fail($sformatf("%0d frames lost at the MAC source", source.lost.size() + lost_before_reset));
    if (source.lost.size() != 0)
      $display("first frame lost at the MAC source: %0d", source.lost[0].index);
    show_flow_counters();
    lost_before_reset = 0;
    if (sink.protocol_errors + dram_model.errors + host_model.errors + registers.errors != 0)
      fail("bus protocol errors");
    if (account_policy) begin
      for (int index = 4; index <= 7; index++) scoreboard.expected_counter.delete(index);
      for (int index = 21; index <= 26; index++) scoreboard.expected_counter.delete(index);
      begin
        int unsigned skipped[8] = '{31, 32, 34, 35, 36, 39, 51, 52};
        foreach (skipped[i]) scoreboard.expected_counter.delete(skipped[i]);
      end
      for (int index = 64; index < 96; index++) scoreboard.expected_counter.delete(index);

      // A new flow shed at the tracker's head gets no record, so FLOW_NEW may fall short of
      // the model by as many packets as the head shed
      if (scoreboard.expected_counter.exists(45)) begin
        longint unsigned head_forwarded, head_dropped, shed;
        registers.read_counter(59, head_forwarded);
        registers.read_counter(60, head_dropped);
        shed = head_forwarded + head_dropped;
        scoreboard.expected_high[45] = scoreboard.expected_counter[45];
        scoreboard.expected_low[45] =
            scoreboard.expected_counter[45] > shed ? scoreboard.expected_counter[45] - shed : 0;
        scoreboard.expected_counter.delete(45);
      end
    end else if (alerts_may_drop) begin
      scoreboard.expected_counter.delete(31);
      scoreboard.expected_counter.delete(32);
    end
    if (shed_after_input) check_head_shedding();
    check_counters();
    if (aged_before_frame >= 0 && !aged_checked)
      fail($sformatf("frame %0d never arrived, so the aged entries were not read", aged_before_frame));
    if (steady_window > 0) check_steady_state();
    check_scan_profile();
    check_slices();
    scoreboard.latency.print();
    if (latency_max >= 0) begin
      longint worst = scoreboard.latency.maximum();
      if (worst < 0 || worst > latency_max)
        fail($sformatf("largest latency %0d cycles, bound %0d", worst, latency_max));
    end
    $display("alerts: %0d records checked, %0d errors", alerts_seen, alert_errors);
  endtask

  initial begin
    int unsigned value;
    logic [31:0] id;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", case_name)) case_name = "headers";
    if (!$value$plusargs("sigs=%s", signatures)) signatures = "corner";
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("bad_image=%s", bad_image));
    void'($value$plusargs("then_case=%s", then_case));
    void'($value$plusargs("epoch_switch_after=%d", epoch_switch_after));
    void'($value$plusargs("epoch_load_at=%d", epoch_load_at));
    void'($value$plusargs("ring_size=%d", ring_entries));
    void'($value$plusargs("coalesce_count=%d", coalesce_count));
    void'($value$plusargs("coalesce_time=%d", coalesce_time));
    void'($value$plusargs("overload_threshold=%d", overload_threshold));
    void'($value$plusargs("sink_stall=%d", sink_stall));
    void'($value$plusargs("reset_after_frames=%d", reset_after_frames));
    void'($value$plusargs("min_handovers=%d", min_handovers));
    void'($value$plusargs("min_returns=%d", min_returns));
    void'($value$plusargs("latency_max=%d", latency_max));
    void'($value$plusargs("steady_window=%d", steady_window));
    equal_seeds = $test$plusargs("equal_seeds");
    void'($value$plusargs("aged_before_frame=%d", aged_before_frame));
    shed_after_input = $test$plusargs("shed_after_input");
    void'($value$plusargs("shed_min=%d", shed_min));
    void'($value$plusargs("index_rows=%d", index_rows));
    flow_seeds = !$test$plusargs("reset_seeds");
    void'($value$plusargs("settle_cycles=%d", settle_cycles));
    void'($value$plusargs("idle_after=%d", idle_after));
    void'($value$plusargs("idle_ns=%d", idle_ns));
    void'($value$plusargs("flow_timeout=%d", flow_timeout));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    void'($value$plusargs("flow_sweep_interval=%d", flow_sweep_interval));
    void'($value$plusargs("overload_frame=%d", overload_frame));
    ring_hold = $test$plusargs("ring_hold");
    void'($value$plusargs("dram_stall_after_frames=%d", dram_stall_after_frames));
    void'($value$plusargs("dram_stall_cycles=%d", dram_stall_cycles));
    void'($value$plusargs("reset_after_stall=%d", reset_after_stall));
    require_pending_reads = $test$plusargs("require_pending_reads");
    account_policy = $test$plusargs("account_policy");
    void'($value$plusargs("overload_min=%d", overload_min));
    alerts_may_drop = $test$plusargs("alerts_may_drop");
    void'($value$plusargs("alerts_kept=%d", alerts_kept));
    host_hold_writes = $test$plusargs("host_hold_writes");
    tready_room_check = $test$plusargs("tready_room_check");
    no_image = $test$plusargs("no_image");
    table_preload = $test$plusargs("table_preload");
    fail_closed = $test$plusargs("fail_closed");
    one_seed = $value$plusargs("flow_seed=%h", one_seed_value);
    register_reset_check = $test$plusargs("register_reset_check");

    tb_cycle = 0;
    time_ns = '0;
    open_case(case_name);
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
    if ($value$plusargs("dram_write_response_delay=%d", value))
      dram_model.write_response_delay = value;
    if ($value$plusargs("dram_reorder=%d", value)) dram_model.reorder = value != 0;
    if ($value$plusargs("dram_read_error=%d", value)) dram_model.read_error_percent = value;
    if ($value$plusargs("dram_write_error=%d", value)) dram_model.write_error_percent = value;
    host_model.read_latency = 200;
    host_model.write_latency = 100;
    host_model.write_response_delay = 200;
    if ($value$plusargs("host_write_response_delay=%d", value))
      host_model.write_response_delay = value;
    host_model.reorder = 0;
    registers.idle_bus();
    $display("dram model: %0d cycles, write responses up to %0d later, reordering %0d",
             dram_model.read_latency, dram_model.write_response_delay, dram_model.reorder);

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
    if (register_reset_check) check_register_resets();

    registers.read(REG_ID, id);
    if (id != 32'h4D474401) fail($sformatf("ID reads %h", id));
    configure_ring();
    apply_settings();
    if (!no_image && table_preload) preload_table(image_length);
    else if (!no_image) start_table_load(image_length);
    $display("table loaded %0d cycles after reset", tb_cycle - reset_released);
    if (bad_image != "") check_bad_image(bad_image, image_length);

    if (epoch_switch_after >= 0) source.hold_from = epoch_switch_after + 1;
    if (idle_after >= 0) source.hold_from = idle_after + 1;
    source.hold_wire = idle_cycles > 0 || epoch_load_at >= 0;
    if (overload_frame >= 0) source.hold_from = overload_frame;
    if (account_policy) scoreboard.allow_policy(fail_closed);
    host_model.writes_held = host_hold_writes;
    if (sink_stall > 0) begin
      sink_ready_percent = sink.ready_percent;
      sink.ready_percent = 0;
      fork
        begin
          automatic longint taken = beats_out;
          repeat (sink_stall) @(posedge clk);
          if (beats_out != taken)
            fail($sformatf("%0d egress beats taken while the sink was held", beats_out - taken));
          sink.ready_percent = sink_ready_percent;
        end
      join_none
    end
    source.start(frames);
    run_traffic(20000);
    if (epoch_switch_after >= 0 && !epoch_switched)
      fail($sformatf("frame %0d never came in, so the epoch never switched", epoch_switch_after));
    if (overload_frame >= 0 && overload_step != 2)
      fail($sformatf("frame %0d never went through with OVERLOAD_THRESHOLD at 0", overload_frame));
    if (idle_after >= 0 && !idle_released)
      fail($sformatf("frames up to %0d never left, so no idle period was skipped", idle_after));

    // Reset in mid-traffic. Every port is offered a transfer in the first cycle after it:
    // an ARP frame on ingress, a register write and read, and the memory models' ready.
    if (reset_at >= 0 || reset_after_frames >= 0 || reset_after_stall >= 0) begin
      logic [31:0] status;
      tb_packet probe[$];
      string next_case;
      tb_pcap::load("dv/tests/cases/non_l4.pcap", "", probe);

      // The probe is the ARP request alone, the only frame of that pcap the scoreboard expects
      while (probe.size() > 1) void'(probe.pop_back());
      next_case = then_case != "" ? then_case : case_name;
      if (then_case != "" && dram_model.writes == 0)
        fail("no flow record was written to DRAM before the reset");
      $display("reset at cycle %0d with %0d frames in and %0d DRAM writes", tb_cycle,
               source.delivered, dram_model.writes);
      lost_before_reset = source.lost.size();
      if (dram_model.stalled())
        $display("reset inside the DRAM stall with %0d reads outstanding", dram_model.reads_outstanding());
      if (require_pending_reads && (!dram_model.stalled() || dram_model.reads_outstanding() == 0))
        fail("no flow record read was outstanding at the reset");
      assert_reset();
      void'(scoreboard.overtaken_at_reset());
      foreach (frames[i]) scoreboard.excuse(frames[i]);
      if (scoreboard.final_check() != 0) fail("frames that left before the reset were wrong");
      image_generation = 0;

      open_case(next_case);
      void'(scoreboard.add_ingress(probe[0]));
      scoreboard.expect_frame(probe[0].index, probe[0].index, 4'h8);
      foreach (scoreboard.expected_counter[index])
      if (index == 0 || index == 4 || index == 14) scoreboard.expected_counter[index]++;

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
      if (index_rows >= 0) begin
        if (status[0]) fail("STATUS.ready set in the first cycle after reset");
        if (probe[0].first_in_cycle - reset_released < index_rows)
          fail($sformatf("ingress took a frame %0d cycles after reset, before the %0d-row index sweep",
                         probe[0].first_in_cycle - reset_released, index_rows));
        $display("first frame taken %0d cycles after reset", probe[0].first_in_cycle - reset_released);
      end

      reset_at = -1;
      reset_after_frames = -1;
      reset_after_stall = -1;
      configure_ring();
      apply_settings();
      if (!no_image) start_table_load(image_length);
      source.start(frames);
      run_traffic(20000);
    end
    close_case();

    // A second case after a reset, with the DRAM model keeping what the first left there
    if (then_case != "" && scoreboard.name != {"scoreboard ", then_case}) begin
      assert_reset();
      repeat (16) @(negedge clk);
      release_reset();
      image_generation = 0;
      open_case(then_case);
      configure_ring();
      apply_settings();
      start_table_load(image_length);
      source.start(frames);
      run_traffic(20000);
      close_case();
    end

    // Latency figure without a bound
    if ($test$plusargs("latency_report")) begin
      scoreboard.latency_target_sizes.print();
      $display("latency report: p99.9 %0d cycles",
               scoreboard.latency_target_sizes.percentile(0.999));
    end

    if ($value$plusargs("latency_target=%d", value)) begin
      longint measured;
      scoreboard.latency_target_sizes.print();
      scoreboard.latency_from_wire.print();
      measured = scoreboard.latency_target_sizes.percentile(0.999);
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
