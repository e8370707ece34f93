// AXI4 memory model and AXI4-Lite master

class tb_axi_burst #(
    int unsigned DATA_W = 256,
    int unsigned ID_W   = 5
);
  logic [ID_W-1:0] id;
  longint unsigned address;
  int unsigned length;
  longint ready_cycle;
  bit error;
  longint serial;
  logic [DATA_W-1:0] data[$];
  logic [DATA_W/8-1:0] strobe[$];
endclass

// Slave memory: set latency, responses reordered across IDs, late write responses,
// a window in which no response starts, and error responses. Write data becomes
// visible to reads only when its response is sent, and a write answered with an
// error is not written.
class tb_axi_mem #(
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
  localparam longint unsigned BYTES = DATA_W / 8;
  localparam int unsigned SIZE = $clog2(DATA_W / 8);

  vif_t vif;
  string name;
  logic [DATA_W-1:0] mem[longint unsigned];

  int unsigned read_latency = 60;
  int unsigned write_latency = 60;
  int unsigned latency_jitter = 0;
  int unsigned write_response_delay = 0;
  int unsigned ready_percent = 100;
  int unsigned rvalid_percent = 100;
  int unsigned max_outstanding = 64;
  bit reorder = 1;
  bit hazard_check = 1;
  logic [DATA_W-1:0] fill = '0;

  // Response stall: no read beat or write response starts from stall_from for
  // stall_cycles cycles, while requests are still taken
  longint stall_from = -1;
  longint stall_cycles;

  // Error responses (SLVERR), drawn per burst
  int unsigned read_error_percent;
  int unsigned write_error_percent;

  // Write channels held off (awready and wready low) while set
  bit writes_held;

  longint reads;
  longint writes;
  longint read_beats;
  longint write_beats;
  longint reordered_reads;
  longint reordered_writes;
  int peak_outstanding;
  longint read_errors_sent;
  longint write_errors_sent;
  longint write_errors_taken;
  longint stalled_responses;
  int errors;
  int print_limit = 10;

  local burst_t read_queue[$];
  local burst_t aw_queue[$];
  local burst_t response_queue[$];
  local logic [DATA_W-1:0] w_data[$];
  local logic [BYTES-1:0] w_strobe[$];
  local bit w_last[$];
  local burst_t read_current;
  local int read_beat;
  local burst_t response_current;
  local longint serial;
  local bit ar_held;
  local logic [ID_W+ADDR_W+8-1:0] ar_fields;
  local bit aw_held;
  local logic [ID_W+ADDR_W+8-1:0] aw_fields;
  local longint ready_until = -1;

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

  function logic [DATA_W-1:0] read_word(longint unsigned address);
    longint unsigned word = address / BYTES;
    return mem.exists(word) ? mem[word] : fill;
  endfunction

  function void write_word(longint unsigned address, logic [DATA_W-1:0] data);
    mem[address/BYTES] = data;
  endfunction

  function byte unsigned read_byte(longint unsigned address);
    logic [DATA_W-1:0] word = read_word(address);
    return word[8*int'(address%BYTES)+:8];
  endfunction

  function void write_byte(longint unsigned address, byte unsigned value);
    logic [DATA_W-1:0] word = read_word(address);
    word[8*int'(address%BYTES)+:8] = value;
    write_word(address, word);
  endfunction

  function int reads_outstanding();
    return read_queue.size() + (read_current != null);
  endfunction

  function int writes_outstanding();
    return aw_queue.size() + response_queue.size() + (response_current != null);
  endfunction

  function int outstanding();
    return read_queue.size() + aw_queue.size() + response_queue.size() +
        (read_current != null) + (response_current != null);
  endfunction

  // Reset of the master: bursts in flight are dropped and nothing more is driven
  function void flush();
    read_queue.delete();
    aw_queue.delete();
    response_queue.delete();
    w_data.delete();
    w_strobe.delete();
    w_last.delete();
    read_current = null;
    response_current = null;
    ar_held = 0;
    aw_held = 0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
  endfunction

  // Holds the slave's ready outputs high for a while, as when offering a transfer
  // in the first cycle after a reset of the master
  function void hold_ready(int cycles);
    ready_until = tb_cycle + cycles;
  endfunction

  function bit stalled();
    return stall_from >= 0 && tb_cycle >= stall_from && tb_cycle < stall_from + stall_cycles;
  endfunction

  // Ends a stall at once, as a reset of the master does
  function void end_stall();
    if (stalled()) stall_cycles = tb_cycle - stall_from;
  endfunction

  local function bit ready_now();
    return tb_cycle < ready_until || $urandom_range(99) < ready_percent;
  endfunction

  local function void check_address(string channel, longint unsigned address, int unsigned length,
                                    logic [2:0] size, logic [1:0] burst);
    longint unsigned last = address + (longint'(length) + 1) * BYTES - 1;
    if (burst != 2'b01)
      error($sformatf("%s burst type %0d, only INCR is expected", channel, burst));
    if (size != 3'(SIZE)) error($sformatf("%s size %0d, full width is %0d", channel, size, SIZE));
    if (address % BYTES != 0) error($sformatf("%s address %h not aligned", channel, address));
    if (address / 4096 != last / 4096)
      error($sformatf("%s burst at %h of %0d beats crosses 4 KB", channel, address, length + 1));
  endfunction

  local function bit overlaps(burst_t a, longint unsigned address, int unsigned length);
    longint unsigned a_end = a.address + (longint'(a.length) + 1) * BYTES;
    longint unsigned b_end = address + (longint'(length) + 1) * BYTES;
    return a.address < b_end && address < a_end;
  endfunction

  local function longint due(int unsigned latency);
    return tb_cycle + latency + (latency_jitter > 0 ? $urandom_range(latency_jitter) : 0);
  endfunction

  // Oldest ready burst of each ID is eligible; with reordering one is drawn at random
  local function int pick(bit responses);
    int eligible[$];
    bit seen_id[longint];
    int size = responses ? response_queue.size() : read_queue.size();
    for (int i = 0; i < size; i++) begin
      burst_t burst = responses ? response_queue[i] : read_queue[i];
      if (seen_id.exists(longint'(burst.id))) continue;
      seen_id[longint'(burst.id)] = 1;
      if (burst.ready_cycle <= tb_cycle) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    if (!reorder) return eligible[0] == 0 ? 0 : -1;
    return eligible[$urandom_range(eligible.size()-1)];
  endfunction

  local function void address_channels();
    if (vif.arvalid && vif.arready) begin
      burst_t burst = new();
      burst.id = vif.arid;
      burst.address = longint'(vif.araddr);
      burst.length = vif.arlen;
      burst.ready_cycle = due(read_latency);
      burst.error = read_error_percent > 0 && $urandom_range(99) < read_error_percent;
      burst.serial = serial;
      serial++;
      check_address("read", burst.address, burst.length, vif.arsize, vif.arburst);
      if (hazard_check) begin
        foreach (aw_queue[i])
        if (overlaps(aw_queue[i], burst.address, burst.length))
          error($sformatf("read of %h while a write to it waits for its data", burst.address));
        foreach (response_queue[i])
        if (overlaps(response_queue[i], burst.address, burst.length))
          error($sformatf("read of %h while a write to it waits for its response", burst.address));
        if (response_current != null && overlaps(response_current, burst.address, burst.length))
          error($sformatf("read of %h while a write to it waits for its response", burst.address));
      end
      read_queue.push_back(burst);
      reads++;
    end

    if (vif.awvalid && vif.awready) begin
      burst_t burst = new();
      burst.id = vif.awid;
      burst.address = longint'(vif.awaddr);
      burst.length = vif.awlen;
      burst.serial = serial;
      serial++;
      check_address("write", burst.address, burst.length, vif.awsize, vif.awburst);
      aw_queue.push_back(burst);
      writes++;
    end

    if (vif.wvalid && vif.wready) begin
      w_data.push_back(vif.wdata);
      w_strobe.push_back(vif.wstrb);
      w_last.push_back(vif.wlast);
      write_beats++;
    end

    // Address and control must hold while valid waits for ready
    if (ar_held && (!vif.arvalid || {vif.arid, vif.araddr, vif.arlen} !== ar_fields))
      error("read address changed or withdrawn before arready");
    ar_held   = vif.arvalid && !vif.arready;
    ar_fields = {vif.arid, vif.araddr, vif.arlen};
    if (aw_held && (!vif.awvalid || {vif.awid, vif.awaddr, vif.awlen} !== aw_fields))
      error("write address changed or withdrawn before awready");
    aw_held   = vif.awvalid && !vif.awready;
    aw_fields = {vif.awid, vif.awaddr, vif.awlen};
  endfunction

  // Join write data to its address in order; W may run ahead of AW
  local function void assemble_writes();
    while (aw_queue.size() > 0 && w_data.size() > aw_queue[0].length) begin
      burst_t burst = aw_queue.pop_front();
      for (int unsigned beat = 0; beat <= burst.length; beat++) begin
        bit last = w_last.pop_front();
        burst.data.push_back(w_data.pop_front());
        burst.strobe.push_back(w_strobe.pop_front());
        if (last != (beat == burst.length))
          error($sformatf("wlast %0d on beat %0d of a %0d-beat write", last, beat, burst.length + 1
                ));
      end
      burst.ready_cycle = due(write_latency) +
          (write_response_delay > 0 ? $urandom_range(write_response_delay) : 0);
      burst.error = write_error_percent > 0 && $urandom_range(99) < write_error_percent;
      response_queue.push_back(burst);
    end
  endfunction

  local function void commit(burst_t burst);
    for (int unsigned beat = 0; beat <= burst.length; beat++) begin
      longint unsigned address = burst.address + longint'(beat) * BYTES;
      logic [DATA_W-1:0] word = read_word(address);
      for (int unsigned b = 0; b < BYTES; b++)
      if (burst.strobe[beat][b]) word[8*b+:8] = burst.data[beat][8*b+:8];
      write_word(address, word);
    end
  endfunction

  task run();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
    forever begin
      @(posedge vif.clk);

      // Read data
      if (read_current != null && vif.rvalid && vif.rready) begin
        read_beats++;
        read_beat++;
        if (read_beat > read_current.length) read_current = null;
      end

      // Write response; the data becomes visible now
      if (response_current != null && vif.bvalid && vif.bready) begin
        if (!response_current.error) commit(response_current);
        else write_errors_taken++;
        response_current = null;
      end

      address_channels();
      assemble_writes();
      if (outstanding() > peak_outstanding) peak_outstanding = outstanding();

      if (stalled() && (read_queue.size() > 0 || response_queue.size() > 0)) stalled_responses++;
      if (read_current == null && !stalled()) begin
        int index = pick(0);
        if (index > 0) reordered_reads++;
        if (index >= 0) begin
          read_current = read_queue[index];
          read_queue.delete(index);
          read_beat = 0;
        end
      end
      if (read_current != null && (!vif.rvalid || vif.rready) && !stalled() && $urandom_range(
              99
          ) < rvalid_percent) begin
        vif.rvalid <= 1'b1;
        vif.rid <= read_current.id;
        vif.rdata <= read_word(read_current.address + longint'(read_beat) * BYTES);
        vif.rresp <= read_current.error ? 2'b10 : 2'b00;
        if (read_current.error && read_beat == 0) read_errors_sent++;
        vif.rlast <= read_beat == read_current.length;
      end else if (read_current == null || !vif.rvalid || vif.rready) begin
        vif.rvalid <= 1'b0;
      end

      if (response_current == null && !stalled()) begin
        int index = pick(1);
        if (index > 0) reordered_writes++;
        if (index >= 0) begin
          response_current = response_queue[index];
          response_queue.delete(index);
          if (response_current.error) write_errors_sent++;
        end
      end
      vif.bvalid <= response_current != null;
      if (response_current != null) begin
        vif.bid   <= response_current.id;
        vif.bresp <= response_current.error ? 2'b10 : 2'b00;
      end

      vif.arready <= read_queue.size() < max_outstanding && ready_now();
      vif.awready <= aw_queue.size() + response_queue.size() < max_outstanding && ready_now() &&
          !writes_held;
      vif.wready <= ready_now() && !writes_held;
    end
  endtask
endclass

class tb_axil_master;
  typedef virtual mgd_axil_if #(
      .ADDR_W(16),
      .DATA_W(32)
  ) vif_t;

  vif_t vif;
  string name;
  semaphore write_lock;
  semaphore read_lock;
  int errors;
  int unsigned timeout_cycles = 10000;

  function new(string name, vif_t vif);
    this.name  = name;
    this.vif   = vif;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  function void idle_bus();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endfunction

  // Presents address and data together, so the slave sees the access in the next cycle
  task write(logic [15:0] address, logic [31:0] data, logic [3:0] strobe = 4'hf);
    bit address_done = 0;
    bit data_done = 0;
    int unsigned waited = 0;
    write_lock.get();
    vif.awaddr  <= address;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strobe;
    vif.wvalid  <= 1'b1;
    vif.bready  <= 1'b1;
    while (1) begin
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) begin
        address_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        data_done = 1;
        vif.wvalid <= 1'b0;
      end
      if (address_done && data_done && vif.bvalid && vif.bready) break;
      if (++waited > timeout_cycles) begin
        errors++;
        $display("%s: write to %h got no response", name, address);
        break;
      end
    end
    if (vif.bresp != 2'b00) begin
      errors++;
      $display("%s: write to %h answered %0d", name, address, vif.bresp);
    end
    vif.bready <= 1'b0;
    write_lock.put();
  endtask

  task read(logic [15:0] address, output logic [31:0] data);
    int unsigned waited = 0;
    read_lock.get();
    vif.araddr  <= address;
    vif.arvalid <= 1'b1;
    vif.rready  <= 1'b1;
    data = 'x;
    while (1) begin
      @(posedge vif.clk);
      if (vif.arvalid && vif.arready) vif.arvalid <= 1'b0;
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        if (vif.rresp != 2'b00) begin
          errors++;
          $display("%s: read of %h answered %0d", name, address, vif.rresp);
        end
        break;
      end
      if (++waited > timeout_cycles) begin
        errors++;
        $display("%s: read of %h got no response", name, address);
        break;
      end
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    read_lock.put();
  endtask

  // Counters are 64 bits; the low read latches the high word
  task read_counter(int index, output longint unsigned value);
    logic [31:0] low, high;
    read(16'(COUNTER_BASE + 8 * index), low);
    read(16'(COUNTER_BASE + 8 * index + 4), high);
    value = {high, low};
  endtask
endclass
