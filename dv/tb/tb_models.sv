// Self-test of the testbench models against stand-ins for the block

/* verilator lint_off WIDTHEXPAND */  // testbench bookkeeping zero-extends where int, longint and bus fields meet

package mgd_tb_selftest_pkg;
  import mgd_tb_pkg::*;

  // Stand-in for the block on the streams: stores whole frames, holds each for a set
  // delay, keeps order within a port and interleaves ports at random. The swap and
  // corrupt faults are deliberate, to prove that the scoreboard catches them.
  class tb_loopback;
    typedef virtual mgd_axis_if #(
        .DATA_W(DATA_W),
        .USER_W(3)
    ) in_vif_t;
    typedef virtual mgd_axis_if #(
        .DATA_W(DATA_W),
        .USER_W(4)
    ) out_vif_t;

    in_vif_t in_vif;
    out_vif_t out_vif;
    int unsigned delay = 20;
    int unsigned ready_percent = 100;
    int unsigned capacity_bytes = 65536;
    longint stall_start = -1;
    longint stall_cycles = 0;
    bit swap_fault;
    bit corrupt_fault;

    int unsigned dropped_mac_errors;
    bit in_reset;
    longint reset_release = -1;
    local tb_packet queues[4][$];
    local tb_packet assembling;
    local tb_packet sending;
    local int beat;
    local int stored_bytes;
    local int frames_out[4];

    function new(in_vif_t in_vif, out_vif_t out_vif);
      this.in_vif  = in_vif;
      this.out_vif = out_vif;
    endfunction

    local function void take_beat();
      if (assembling == null) begin
        assembling = new(-1);
        assembling.port = in_vif.tuser[1:0];
      end
      for (int i = 0; i < BEAT_BYTES; i++)
      if (in_vif.tkeep[i]) assembling.data.push_back(in_vif.tdata[8*i+:8]);
      if (in_vif.tlast) begin
        assembling.last_in_cycle = tb_cycle;
        if (in_vif.tuser[2] || assembling.data.size() < MIN_FRAME_BYTES ||
            assembling.data.size() > MAX_FRAME_BYTES) begin
          dropped_mac_errors++;
        end else begin
          queues[assembling.port].push_back(assembling);
          stored_bytes += assembling.data.size();
        end
        assembling = null;
      end
    endfunction

    local function void choose_frame();
      int ports[$];
      int port;
      for (int p = 0; p < 4; p++) begin
        if (swap_fault && p == 0 && frames_out[0] == 4 && queues[0].size() < 2) continue;
        if (queues[p].size() > 0 && queues[p][0].last_in_cycle + delay <= tb_cycle + 1)
          ports.push_back(p);
      end
      if (ports.size() == 0) return;
      port = ports[$urandom_range(ports.size()-1)];
      if (swap_fault && port == 0 && frames_out[0] == 4 && queues[0].size() > 1) begin
        sending = queues[0][1];
        queues[0].delete(1);
      end else begin
        sending = queues[port].pop_front();
      end
      if (corrupt_fault && frames_out[port] == 6) begin
        int last = sending.data.size() - 1;
        sending.data[last] = sending.data[last] ^ 8'h01;
      end
      frames_out[port]++;
      beat = 0;
    endfunction

    local function void drive_beat();
      logic [DATA_W-1:0] data = '0;
      logic [BEAT_BYTES-1:0] keep = '0;
      int unsigned base = beat * BEAT_BYTES;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        if (base + i < sending.data.size()) begin
          data[8*i+:8] = sending.data[base+i];
          keep[i] = 1'b1;
        end
      end
      out_vif.tdata  <= data;
      out_vif.tkeep  <= keep;
      out_vif.tlast  <= base + BEAT_BYTES >= sending.data.size();
      out_vif.tuser  <= {2'b00, sending.port};
      out_vif.tvalid <= 1'b1;
    endfunction

    // Reset drops every stored frame; ready and valid stay low for two cycles after it
    function void hold_reset(bit value);
      if (value) begin
        for (int p = 0; p < 4; p++) queues[p].delete();
        assembling = null;
        sending = null;
        stored_bytes = 0;
        in_vif.tready  <= 1'b0;
        out_vif.tvalid <= 1'b0;
      end else begin
        reset_release = tb_cycle;
      end
      in_reset = value;
    endfunction

    function bit settling();
      return in_reset || (reset_release >= 0 && tb_cycle + 1 < reset_release + 2);
    endfunction

    task run();
      in_vif.tready  <= 1'b0;
      out_vif.tvalid <= 1'b0;
      out_vif.tdata  <= '0;
      out_vif.tkeep  <= '0;
      out_vif.tlast  <= 1'b0;
      out_vif.tuser  <= '0;
      forever begin
        @(posedge in_vif.clk);
        if (in_reset) continue;
        if (in_vif.tvalid && in_vif.tready) take_beat();
        if (sending != null && out_vif.tvalid && out_vif.tready) begin
          beat++;
          if (beat == sending.beats()) begin
            stored_bytes -= sending.data.size();
            sending = null;
          end
        end
        if (sending == null && !settling()) choose_frame();
        if (sending != null && (!out_vif.tvalid || out_vif.tready)) drive_beat();
        else if (sending == null) out_vif.tvalid <= 1'b0;
        in_vif.tready <= !settling() && stored_bytes + MAX_FRAME_BYTES <= capacity_bytes &&
            !(tb_cycle + 1 >= stall_start && tb_cycle + 1 < stall_start + stall_cycles) &&
            $urandom_range(
            99
        ) < ready_percent;
      end
    endtask
  endclass

  // Random reads and writes on several IDs against a byte-exact reference. Writes and
  // reads run in separate phases, so every read has one right answer.
  class tb_axi_traffic #(
      int unsigned DATA_W = 256,
      int unsigned ADDR_W = 40,
      int unsigned ID_W   = 5
  );
    typedef virtual mgd_axi_if #(
        .DATA_W(DATA_W),
        .ADDR_W(ADDR_W),
        .ID_W  (ID_W)
    ) vif_t;
    typedef tb_axi_burst#(DATA_W, ID_W) burst_t;
    localparam int unsigned BYTES = DATA_W / 8;

    vif_t vif;
    string name;
    int unsigned ids = 4;
    longint unsigned base = 'h1000;
    int unsigned span_words = 256;
    int unsigned max_beats = 8;
    int unsigned min_read_latency;
    int unsigned min_write_latency;

    logic [DATA_W-1:0] reference[longint unsigned];
    int errors;
    longint read_bursts;
    longint write_bursts;
    longint cross_id_reorders;
    longint read_errors_seen;
    longint write_errors_seen;
    int print_limit = 10;

    local burst_t pending_reads[$];
    local burst_t pending_writes[$];

    function new(string name, vif_t vif);
      this.name = name;
      this.vif  = vif;
    endfunction

    local function void error(string text);
      errors++;
      if (print_limit > 0) begin
        $display("%s: %s at cycle %0d", name, text, tb_cycle);
        print_limit--;
      end
    endfunction

    function void idle_bus();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b1;
      vif.rready  <= 1'b1;
      vif.awid    <= '0;
      vif.awaddr  <= '0;
      vif.awlen   <= '0;
      vif.awsize  <= '0;
      vif.awburst <= '0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.wlast   <= 1'b0;
      vif.arid    <= '0;
      vif.araddr  <= '0;
      vif.arlen   <= '0;
      vif.arsize  <= '0;
      vif.arburst <= '0;
    endfunction

    local function burst_t random_burst();
      burst_t burst = new();
      int unsigned beats = $urandom_range(max_beats, 1);
      longint unsigned word = $urandom_range(span_words - beats);
      // Keep every burst inside one 4 KB page
      if ((word * BYTES) / 4096 != ((word + beats) * BYTES - 1) / 4096)
        word = ((word + beats) * BYTES - 1) / 4096 * 4096 / BYTES;
      burst.id = ID_W'($urandom_range(ids - 1));
      burst.address = base + word * BYTES;
      burst.length = beats - 1;
      return burst;
    endfunction

    // Response channels are watched every cycle while a phase runs
    local function void collect();
      if (vif.rvalid && vif.rready) begin
        int index = -1;
        foreach (pending_reads[i]) begin
          if (pending_reads[i].id == vif.rid) begin
            index = i;
            break;
          end
        end
        if (index < 0) begin
          error($sformatf("read data for ID %0d with no read outstanding", vif.rid));
        end else begin
          burst_t burst = pending_reads[index];
          longint unsigned address = burst.address + longint'(burst.data.size()) * BYTES;
          logic [DATA_W-1:0] expected = reference.exists(
              address / BYTES
          ) ? reference[address/BYTES] : '0;
          if (burst.data.size() == 0) begin
            if (index != 0) cross_id_reorders++;
            if (tb_cycle - burst.ready_cycle < min_read_latency)
              error($sformatf("read answered after %0d cycles", tb_cycle - burst.ready_cycle));
          end
          if (vif.rresp != 2'b00) begin
            if (burst.data.size() == 0) read_errors_seen++;
          end else if (vif.rdata !== expected) begin
            error($sformatf("read of %h returned wrong data", address));
          end
          burst.data.push_back(vif.rdata);
          if (vif.rlast != (burst.data.size() == burst.length + 1))
            error($sformatf(
                  "rlast %0d on beat %0d of %0d", vif.rlast, burst.data.size(), burst.length + 1));
          if (vif.rlast) pending_reads.delete(index);
        end
      end
      if (vif.bvalid && vif.bready) begin
        int index = -1;
        foreach (pending_writes[i]) begin
          if (pending_writes[i].id == vif.bid) begin
            index = i;
            break;
          end
        end
        if (index < 0) begin
          error($sformatf("write response for ID %0d with no write outstanding", vif.bid));
        end else begin
          burst_t burst = pending_writes[index];
          if (index != 0) cross_id_reorders++;
          if (tb_cycle - burst.ready_cycle < min_write_latency)
            error($sformatf("write answered after %0d cycles", tb_cycle - burst.ready_cycle));

          // A write answered with an error leaves the memory as it was
          if (vif.bresp != 2'b00) begin
            write_errors_seen++;
          end else begin
            for (int unsigned beat = 0; beat <= burst.length; beat++) begin
              longint unsigned word = burst.address / BYTES + beat;
              logic [DATA_W-1:0] value = reference.exists(word) ? reference[word] : '0;
              for (int unsigned b = 0; b < BYTES; b++)
              if (burst.strobe[beat][b]) value[8*b+:8] = burst.data[beat][8*b+:8];
              reference[word] = value;
            end
          end
          pending_writes.delete(index);
        end
      end
    endfunction

    task write_phase(int count);
      burst_t issue[$];
      burst_t data_queue[$];
      int beat = 0;
      bit aw_busy = 0;
      bit w_busy = 0;
      for (int i = 0; i < count; i++) begin
        burst_t burst = random_burst();
        for (int unsigned b = 0; b <= burst.length; b++) begin
          logic [DATA_W-1:0] data;
          for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom();
          burst.data.push_back(data);
          burst.strobe.push_back($urandom_range(3) == 0 ? {BYTES{1'b1}} ^ BYTES'($urandom()) : '1);
        end
        issue.push_back(burst);
        data_queue.push_back(burst);
      end
      while (issue.size() > 0 || data_queue.size() > 0 || aw_busy || w_busy ||
             pending_writes.size() > 0) begin
        @(posedge vif.clk);
        collect();
        if (aw_busy && vif.awready) aw_busy = 0;
        if (w_busy && vif.wready) begin
          w_busy = 0;
          beat++;
          if (beat > data_queue[0].length) begin
            void'(data_queue.pop_front());
            beat = 0;
          end
        end
        if (!aw_busy && issue.size() > 0 && $urandom_range(3) != 0) begin
          burst_t burst = issue.pop_front();
          burst.ready_cycle = tb_cycle + 1;
          pending_writes.push_back(burst);
          write_bursts++;
          vif.awid <= burst.id;
          vif.awaddr <= ADDR_W'(burst.address);
          vif.awlen <= 8'(burst.length);
          vif.awsize <= 3'($clog2(BYTES));
          vif.awburst <= 2'b01;
          vif.awvalid <= 1'b1;
          aw_busy = 1;
        end else if (!aw_busy) begin
          vif.awvalid <= 1'b0;
        end
        if (!w_busy && data_queue.size() > 0 && $urandom_range(3) != 0) begin
          vif.wdata  <= data_queue[0].data[beat];
          vif.wstrb  <= data_queue[0].strobe[beat];
          vif.wlast  <= beat == data_queue[0].length;
          vif.wvalid <= 1'b1;
          w_busy = 1;
        end else if (!w_busy) begin
          vif.wvalid <= 1'b0;
        end
      end
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
    endtask

    task read_phase(int count);
      bit ar_busy = 0;
      int issued = 0;
      while (issued < count || ar_busy || pending_reads.size() > 0) begin
        @(posedge vif.clk);
        collect();
        if (ar_busy && vif.arready) ar_busy = 0;
        if (!ar_busy && issued < count && $urandom_range(3) != 0) begin
          burst_t burst = random_burst();
          burst.ready_cycle = tb_cycle + 1;
          pending_reads.push_back(burst);
          read_bursts++;
          issued++;
          vif.arid <= burst.id;
          vif.araddr <= ADDR_W'(burst.address);
          vif.arlen <= 8'(burst.length);
          vif.arsize <= 3'($clog2(BYTES));
          vif.arburst <= 2'b01;
          vif.arvalid <= 1'b1;
          ar_busy = 1;
        end else if (!ar_busy) begin
          vif.arvalid <= 1'b0;
        end
      end
      vif.arvalid <= 1'b0;
    endtask

    // A read of a word whose write has not been answered yet; the memory model must object
    task hazard_probe();
      burst_t burst = random_burst();
      burst.length = 0;
      burst.data.push_back('1);
      burst.strobe.push_back('1);
      burst.ready_cycle = tb_cycle + 1;
      pending_writes.push_back(burst);
      vif.awid <= burst.id;
      vif.awaddr <= ADDR_W'(burst.address);
      vif.awlen <= 0;
      vif.awsize <= 3'($clog2(BYTES));
      vif.awburst <= 2'b01;
      vif.awvalid <= 1'b1;
      vif.wdata <= '1;
      vif.wstrb <= '1;
      vif.wlast <= 1'b1;
      vif.wvalid <= 1'b1;
      do begin
        @(posedge vif.clk);
        collect();
        if (vif.awready) vif.awvalid <= 1'b0;
        if (vif.wready) vif.wvalid <= 1'b0;
      end while (vif.awvalid && !vif.awready || vif.wvalid && !vif.wready);
      vif.awvalid <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.arid <= burst.id;
      vif.araddr <= ADDR_W'(burst.address);
      vif.arlen <= 0;
      vif.arsize <= 3'($clog2(BYTES));
      vif.arburst <= 2'b01;
      vif.arvalid <= 1'b1;
      do begin
        @(posedge vif.clk);
        collect();
      end while (!vif.arready);
      vif.arvalid <= 1'b0;
      // Wait out the write; the read's data is not checked, as it raced the write
      while (pending_writes.size() > 0) begin
        @(posedge vif.clk);
        if (vif.bvalid && vif.bready) collect();
      end
      vif.rready <= 1'b1;
    endtask
  endclass
endpackage

// Register slave stand-in: 16 read-write registers and four free-running 64-bit counters
// whose low-word read latches the high word
module tb_csr_standin (
    input logic clk,
    input logic rst_n,
    mgd_axil_if csr
);
  logic [31:0] registers[16];
  logic [63:0] counters[4];
  logic [31:0] latched_high;
  logic write_address_seen, write_data_seen;
  logic [15:0] write_address;
  logic [31:0] write_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 16; i++) registers[i] <= '0;
      for (int i = 0; i < 4; i++) counters[i] <= 64'(i) << 32;
      csr.awready <= 1'b0;
      csr.wready <= 1'b0;
      csr.bvalid <= 1'b0;
      csr.bresp <= '0;
      csr.arready <= 1'b0;
      csr.rvalid <= 1'b0;
      csr.rresp <= '0;
      csr.rdata <= '0;
      latched_high <= '0;
      write_address_seen <= 1'b0;
      write_data_seen <= 1'b0;
      write_address <= '0;
      write_data <= '0;
    end else begin
      for (int i = 0; i < 4; i++) counters[i] <= counters[i] + 64'(i + 1);

      // Write address and data may come in either order
      csr.awready <= !write_address_seen && !csr.bvalid && $urandom_range(3) != 0;
      csr.wready  <= !write_data_seen && !csr.bvalid && $urandom_range(3) != 0;
      if (csr.awvalid && csr.awready) begin
        write_address_seen <= 1'b1;
        write_address <= csr.awaddr;
        csr.awready <= 1'b0;
      end
      if (csr.wvalid && csr.wready) begin
        write_data_seen <= 1'b1;
        write_data <= csr.wdata;
        csr.wready <= 1'b0;
      end
      if (write_address_seen && write_data_seen && !csr.bvalid) begin
        if (write_address < 16'h40) registers[write_address[5:2]] <= write_data;
        csr.bvalid <= 1'b1;
        write_address_seen <= 1'b0;
        write_data_seen <= 1'b0;
      end
      if (csr.bvalid && csr.bready) csr.bvalid <= 1'b0;

      csr.arready <= !csr.rvalid && $urandom_range(3) != 0;
      if (csr.arvalid && csr.arready) begin
        csr.arready <= 1'b0;
        csr.rvalid  <= 1'b1;
        if (csr.araddr < 16'h40) begin
          csr.rdata <= registers[csr.araddr[5:2]];
        end else if (csr.araddr >= 16'h1000 && csr.araddr < 16'h1020) begin
          if (csr.araddr[2]) begin
            csr.rdata <= latched_high;
          end else begin
            csr.rdata <= counters[csr.araddr[4:3]][31:0];
            latched_high <= counters[csr.araddr[4:3]][63:32];
          end
        end else begin
          csr.rdata <= '0;
        end
      end
      if (csr.rvalid && csr.rready) csr.rvalid <= 1'b0;
    end
  end
endmodule

module tb_models;
  import mgd_tb_pkg::*;
  import mgd_tb_selftest_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  always @(negedge clk) tb_cycle <= tb_cycle + 1;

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

  tb_csr_standin csr_standin (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr)
  );

  string test_name;
  bit reset_window;
  longint release_cycle = -1;
  bit offered_after_reset;
  int reset_transfers;

  // Nothing may be taken while the stand-in is in reset or settling after it
  always @(posedge clk) begin
    if (reset_window && ingress.tvalid && ingress.tready &&
        (release_cycle < 0 || tb_cycle < release_cycle + 2))
      reset_transfers++;
    if (release_cycle >= 0 && tb_cycle == release_cycle + 1 && ingress.tvalid)
      offered_after_reset = 1;
  end

  int unsigned seed = 1;
  longint watchdog_cycles = 2_000_000;
  int failures;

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

  // Streams through the loopback stand-in
  task automatic stream_test(string mode);
    tb_packet frames[$];
    tb_scoreboard scoreboard;
    tb_mac_source source;
    tb_mac_sink sink;
    tb_loopback loopback;
    string pcap, side;
    int unsigned value;
    int errors;
    longint idle_since;

    if (!$value$plusargs("pcap=%s", pcap)) pcap = "dv/tests/cases/imix_8_flows.pcap";
    if (!$value$plusargs("ingress=%s", side)) side = "";
    tb_pcap::load(pcap, side, frames);
    if (frames.size() == 0) $fatal(1, "%s holds no frames", pcap);

    scoreboard = new("scoreboard");
    scoreboard.set_ingress(frames);
    scoreboard.load_expectations({pcap.substr(0, pcap.len() - 6), ".expect"}, 1);
    foreach (frames[i]) begin
      if (frames[i].mac_error || frames[i].data.size() < MIN_FRAME_BYTES ||
          frames[i].data.size() > MAX_FRAME_BYTES)
        scoreboard.expect_drop(i, "mac_error");
      else scoreboard.expect_frame(i, frames[i].port, {2'b00, frames[i].port});
    end
    source = new("source", ingress);
    source.scoreboard = scoreboard;
    sink = new("sink", egress, scoreboard);
    loopback = new(ingress, egress);
    if ($value$plusargs("rate=%d", value)) source.rate_percent = value;
    if ($value$plusargs("fifo=%d", value)) source.fifo_bytes = value;
    if ($value$plusargs("bubble=%d", value)) source.bubble_percent = value;
    if ($value$plusargs("sink_ready=%d", value)) sink.ready_percent = value;
    if ($value$plusargs("dut_ready=%d", value)) loopback.ready_percent = value;
    if ($value$plusargs("delay=%d", value)) loopback.delay = value;
    sink.bursty = $test$plusargs("bursty");
    if (mode == "loss") begin
      loopback.stall_start = 2000;
      loopback.stall_cycles = 3000;
      source.fifo_bytes = 16384;
    end
    loopback.swap_fault = mode == "order_fault";
    loopback.corrupt_fault = mode == "corrupt_fault";

    fork
      source.run();
      sink.run();
      loopback.run();
    join_none
    source.start(frames);

    // Reset of the stand-in in mid-traffic; the source offers a frame in the first
    // cycle after it, and a second pass is checked in full
    if (mode == "reset") begin
      tb_scoreboard first_pass = scoreboard;
      tb_packet again[$];
      wait (tb_cycle == 3000);
      @(negedge clk);
      loopback.hold_reset(1);
      source.flush();
      sink.flush();
      reset_window = 1;
      repeat (16) @(negedge clk);
      foreach (frames[i]) first_pass.excuse(frames[i]);
      if (first_pass.final_check() != 0) fail("frames that left before the reset were wrong");
      if (first_pass.matched_frames == 0) fail("no frame left before the reset");

      tb_pcap::load(pcap, side, again);
      scoreboard = new("scoreboard after reset");
      scoreboard.set_ingress(again);
      foreach (again[i]) begin
        if (source.flagged(again[i])) scoreboard.expect_drop(i, "mac_error");
        else scoreboard.expect_frame(i, again[i].port, {2'b00, again[i].port});
      end
      source.scoreboard = scoreboard;
      sink.scoreboard = scoreboard;
      frames = again;
      source.start(frames, 1);
      repeat (2) @(negedge clk);
      loopback.hold_reset(0);
      release_cycle = tb_cycle;
      @(posedge clk);
      @(posedge clk);
      if (!offered_after_reset) fail("the source offered nothing in the first cycle after reset");
      repeat (4) @(posedge clk);
      reset_window = 0;
    end

    // Run until the source is done and egress has been quiet for a while
    idle_since = tb_cycle;
    while (!(source.finished() && tb_cycle - idle_since > 2000)) begin
      @(posedge clk);
      if (egress.tvalid || !source.finished()) idle_since = tb_cycle;
    end
    errors = scoreboard.final_check();
    scoreboard.latency.print();
    $display(
        "source: %0d delivered, %0d lost, peak FIFO %0d bytes; loopback dropped %0d MAC errors",
        source.delivered, source.lost.size(), source.peak_fifo_bytes(),
        loopback.dropped_mac_errors);
    if (sink.protocol_errors != 0)
      fail($sformatf("%0d stream protocol errors", sink.protocol_errors));
    if (source.delivered + source.lost.size() != frames.size()) fail("source lost track of frames");

    case (mode)
      "stream": begin
        int mac_errors = 0;
        foreach (frames[i])
        mac_errors += frames[i].mac_error || frames[i].data.size() < MIN_FRAME_BYTES ||
              frames[i].data.size() > MAX_FRAME_BYTES;
        if (errors != 0) fail($sformatf("%0d scoreboard errors", errors));
        if (source.lost.size() != 0)
          fail($sformatf("%0d frames lost at the source", source.lost.size()));
        if (scoreboard.matched_frames + mac_errors != frames.size())
          fail("not every frame was matched");
        if (loopback.dropped_mac_errors != mac_errors)
          fail("MAC error flags did not reach the stand-in");

        // Offered load, counted on the wire with each frame's overhead
        if (source.rate_percent == 100 && source.bubble_percent == 0 && loopback.ready_percent == 100 &&
            frames.size() > 100) begin
          real wire_bytes = 0.0;
          real rate;
          longint elapsed = frames[frames.size()-1].last_in_cycle - frames[0].first_in_cycle;
          foreach (frames[i]) wire_bytes += real'(frames[i].data.size() + LINE_OVERHEAD_BYTES);
          rate = wire_bytes * 8.0 / (real'(elapsed) * 2.5);
          $display("source: %0.2f Gb/s offered on the wire", rate);
          if (rate < 97.0 || rate > 101.0) fail($sformatf("line rate %0.2f Gb/s, not 100", rate));
        end
        // With an always-ready sink no frame waits longer than the stand-in's own delay
        // plus the frames ahead of it
        if (scoreboard.latency.percentile(0.0) != loopback.delay)
          fail($sformatf(
               "smallest latency %0d, stand-in delay %0d",
               scoreboard.latency.percentile(
                   0.0
               ),
               loopback.delay
               ));
      end
      "reset": begin
        if (errors != 0) fail($sformatf("%0d scoreboard errors after the reset", errors));
        if (reset_transfers != 0) fail($sformatf("%0d beats taken in reset", reset_transfers));
        if (source.lost.size() != 0) fail("frames lost at the source");
      end
      "loss": begin
        if (source.lost.size() == 0) fail("a 3,000-cycle stall lost no frame at the source");
        if (errors != 0)
          fail($sformatf("%0d scoreboard errors besides the excused losses", errors));
      end
      "order_fault": begin
        if (scoreboard.order_errors != 1 || scoreboard.unknown_frames != 0 || scoreboard.missing != 0)
          fail($sformatf(
               "one swap gave %0d order errors, %0d unknown and %0d missing frames",
               scoreboard.order_errors,
               scoreboard.unknown_frames,
               scoreboard.missing
               ));
      end
      "corrupt_fault": begin
        if (scoreboard.unknown_frames != 1 || scoreboard.missing != 1 || scoreboard.order_errors != 0)
          fail($sformatf(
               "a changed byte gave %0d unknown, %0d missing and %0d reordered frames",
               scoreboard.unknown_frames,
               scoreboard.missing,
               scoreboard.order_errors
               ));
      end
      default: $fatal(1, "unknown stream mode %s", mode);
    endcase
  endtask

  // AXI4 memory model against the traffic generator
  task automatic axi_test();
    tb_axi_mem #(256, 40, 5) dram_model;
    tb_axi_mem #(128, 64, 4) host_model;
    tb_axi_traffic #(256, 40, 5) dram_traffic;
    tb_axi_traffic #(128, 64, 4) host_traffic;
    int unsigned latency = 60;
    void'($value$plusargs("dram_latency=%d", latency));

    dram_model = new("dram", dram);
    dram_model.read_latency = latency;
    dram_model.write_latency = 10;
    dram_model.write_response_delay = 40;
    dram_model.ready_percent = 70;
    dram_model.rvalid_percent = 80;
    dram_traffic = new("dram traffic", dram);
    dram_traffic.ids = 8;
    dram_traffic.min_read_latency = latency;
    dram_traffic.min_write_latency = 10;

    host_model = new("host", host);
    host_model.read_latency = 100;
    host_model.latency_jitter = 50;
    host_model.write_latency = 30;
    host_model.reorder = 0;
    host_traffic = new("host traffic", host);
    host_traffic.ids = 4;
    host_traffic.max_beats = 16;
    host_traffic.base = 'h1_0000_0000;
    host_traffic.min_read_latency = 100;
    host_traffic.min_write_latency = 30;

    dram_traffic.idle_bus();
    host_traffic.idle_bus();
    fork
      dram_model.run();
      host_model.run();
    join_none
    repeat (2) @(posedge clk);

    fork
      begin
        for (int round = 0; round < 4; round++) begin
          dram_traffic.write_phase(200);
          dram_traffic.read_phase(200);
        end
      end
      begin
        for (int round = 0; round < 3; round++) begin
          host_traffic.write_phase(60);
          host_traffic.read_phase(60);
        end
      end
    join

    $display(
        "dram: %0d reads, %0d writes, %0d reads and %0d write responses reordered, peak %0d outstanding",
        dram_model.reads, dram_model.writes, dram_model.reordered_reads,
        dram_model.reordered_writes, dram_model.peak_outstanding);
    $display("host: %0d reads, %0d writes, %0d reordered, peak %0d outstanding", host_model.reads,
             host_model.writes, host_model.reordered_reads + host_model.reordered_writes,
             host_model.peak_outstanding);
    if (dram_traffic.errors + host_traffic.errors != 0)
      fail($sformatf("%0d traffic check errors", dram_traffic.errors + host_traffic.errors));
    if (dram_model.errors + host_model.errors != 0)
      fail($sformatf("%0d memory model errors", dram_model.errors + host_model.errors));
    if (dram_model.reordered_reads == 0 || dram_model.reordered_writes == 0)
      fail("the DRAM model never reordered across IDs");
    if (dram_traffic.cross_id_reorders == 0) fail("the traffic never saw a reordered response");
    if (host_model.reordered_reads + host_model.reordered_writes != 0)
      fail("the host model reordered with reordering off");
    if (dram_model.peak_outstanding < 8) fail("the DRAM model never held eight bursts");

    // Reading a word before its write is answered is flagged
    dram_model.write_latency = 200;
    dram_traffic.hazard_probe();
    if (dram_model.errors != 1)
      fail($sformatf(
           "read-before-write-response gave %0d model errors, expected 1", dram_model.errors));
  endtask

  // Response stall and error responses of the DRAM model
  tb_axi_mem #(256, 40, 5) fault_model;
  longint stall_handshakes;
  always @(posedge clk) begin
    if ((dram.rvalid && dram.rready || dram.bvalid && dram.bready) && fault_model != null &&
        fault_model.stall_from >= 0 && tb_cycle >= fault_model.stall_from + 2 &&
        tb_cycle < fault_model.stall_from + fault_model.stall_cycles)
      stall_handshakes++;
  end

  task automatic axi_fault_test();
    tb_axi_traffic #(256, 40, 5) traffic;
    longint resumed;

    fault_model = new("dram", dram);
    fault_model.read_latency = 60;
    fault_model.write_latency = 20;
    fault_model.write_response_delay = 200;
    fault_model.read_error_percent = 20;
    fault_model.write_error_percent = 20;
    traffic = new("dram traffic", dram);
    traffic.ids = 8;
    traffic.min_read_latency = 60;
    traffic.min_write_latency = 20;
    traffic.idle_bus();
    fork
      fault_model.run();
    join_none
    repeat (2) @(posedge clk);

    // A stall of 2,000 cycles from cycle 600, inside the first write and read phases
    fault_model.stall_from = 600;
    fault_model.stall_cycles = 2000;
    for (int round = 0; round < 3; round++) begin
      traffic.write_phase(150);
      traffic.read_phase(150);
    end
    resumed = fault_model.stall_from + fault_model.stall_cycles;

    $display("dram: %0d reads, %0d writes, %0d read and %0d write errors sent, %0d stalled cycles",
             fault_model.reads, fault_model.writes, fault_model.read_errors_sent,
             fault_model.write_errors_sent, fault_model.stalled_responses);
    if (traffic.errors + fault_model.errors != 0)
      fail($sformatf("%0d traffic and %0d model errors", traffic.errors, fault_model.errors));
    if (stall_handshakes != 0)
      fail($sformatf("%0d responses taken inside the stall window", stall_handshakes));
    if (fault_model.stalled_responses < 1000)
      fail($sformatf("responses waited in only %0d cycles of the stall",
                     fault_model.stalled_responses));
    if (tb_cycle < resumed) fail("the traffic ended before the stall did");
    if (fault_model.read_errors_sent == 0 || fault_model.write_errors_sent == 0)
      fail("no error response was drawn");
    if (traffic.read_errors_seen != fault_model.read_errors_sent ||
        traffic.write_errors_seen != fault_model.write_errors_sent)
      fail($sformatf("%0d read and %0d write errors seen, %0d and %0d sent",
                     traffic.read_errors_seen, traffic.write_errors_seen,
                     fault_model.read_errors_sent, fault_model.write_errors_sent));

    // With the write channels held, no write is taken
    fault_model.writes_held = 1;
    repeat (3) @(posedge clk);
    begin
      longint writes_before = fault_model.writes;
      fork
        traffic.write_phase(4);
        begin
          repeat (200) @(posedge clk);
          if (fault_model.writes != writes_before)
            fail("a write was taken while the write channels were held");
          fault_model.writes_held = 0;
        end
      join
    end
    if (traffic.errors + fault_model.errors != 0) fail("errors after the held writes");
  endtask

  // AXI4-Lite driver against the register stand-in
  task automatic axil_test();
    tb_axil_master master = new("csr", csr);
    logic [31:0] written[16];
    logic [31:0] value;
    longint unsigned counter, previous;
    master.idle_bus();
    repeat (2) @(posedge clk);
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < 16; i++) begin
        written[i] = $urandom();
        master.write(16'(4 * i), written[i]);
      end
      for (int i = 15; i >= 0; i--) begin
        master.read(16'(4 * i), value);
        if (value !== written[i])
          fail($sformatf("register %0d read %h, wrote %h", i, value, written[i]));
      end
    end

    // Reads and writes on their own channels at the same time
    for (int round = 0; round < 20; round++) begin
      int target = $urandom_range(15);
      int other = (target + 1 + $urandom_range(14)) % 16;
      logic [31:0] fresh = $urandom();
      fork
        master.write(16'(4 * target), fresh);
        master.read(16'(4 * other), value);
      join
      if (value !== written[other])
        fail($sformatf("register %0d read %h beside a write, wrote %h", other, value, written[other]
             ));
      written[target] = fresh;
    end
    for (int i = 0; i < 16; i++) begin
      master.read(16'(4 * i), value);
      if (value !== written[i])
        fail($sformatf("register %0d read %h, wrote %h", i, value, written[i]));
    end

    // Counter i steps by i + 1 each cycle from i << 32, so its high word stays i
    for (int i = 0; i < 4; i++) begin
      previous = 0;
      for (int round = 0; round < 5; round++) begin
        master.read_counter(i, counter);
        if (counter[63:32] != 32'(i))
          fail($sformatf("counter %0d high word %h", i, counter[63:32]));
        if (counter <= previous)
          fail($sformatf("counter %0d went from %0d to %0d", i, previous, counter));
        previous = counter;
      end
    end
    if (master.errors != 0) fail($sformatf("%0d AXI4-Lite response errors", master.errors));
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    tb_cycle = 0;
    ingress.tvalid = 1'b0;
    egress.tready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    case (test_name)
      "stream", "loss", "order_fault", "corrupt_fault", "reset": stream_test(test_name);
      "axi": axi_test();
      "axi_faults": axi_fault_test();
      "axil": axil_test();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (failures != 0) $fatal(1, "%0d checks failed", failures);
    $display("TEST PASSED");
    $finish;
  end
endmodule
/* verilator lint_on WIDTHEXPAND */
