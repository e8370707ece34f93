// Unit testbench of mgd_flow_tracker with the AXI4 DRAM model and a
// transaction-level flow model
/* verilator lint_off WIDTHEXPAND */  // cycle bookkeeping zero-extends where int and longint meet
module tb_flow_tracker;

  import mgd_pkg::*;
  import mgd_tb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned STALL_LIMIT = 20_000;

  // Clock and DUT ports
  logic clk;
  logic rst_n;
  logic [31:0] flow_seed[3];
  logic [31:0] flow_timeout;
  logic [DRAM_ADDR_W-1:0] flow_table_base;
  logic [31:0] flow_sweep_interval;
  logic [63:0] time_ns;
  logic index_ready;
  // Overload at the tracker's head, off unless a case sets it
  logic overload_active = 1'b0;
  logic fail_closed = 1'b0;
  logic desc_valid;
  logic desc_ready;
  pkt_desc_t desc;
  logic desc_scan;
  logic flow_desc_valid;
  logic flow_desc_ready;
  flow_desc_t flow_desc;
  logic carry_read_valid;
  logic carry_read_ready;
  flow_handle_t carry_read_flow;
  pkt_id_t carry_read_id;
  logic carry_resp_valid;
  pkt_id_t carry_resp_id;
  carry_t carry_resp;
  logic [SLICES-1:0] carry_write_valid;
  pkt_id_t carry_write_id[SLICES];
  job_tag_t carry_write_tag[SLICES];
  carry_t carry_write[SLICES];
  logic carry_ack_valid;
  pkt_id_t carry_ack_id;
  job_tag_t carry_ack_tag;
  flow_handle_t carry_ack_flow;
  logic completion_valid;
  logic completion_ready;
  flow_completion_t completion;
  logic result_valid;
  flow_result_t result;
  logic notice_valid;
  pkt_id_t notice_id;
  logic [COUNTERS-1:0] count_pulse;

  mgd_axi_if #(
      .DATA_W(DRAM_DATA_W),
      .ADDR_W(DRAM_ADDR_W),
      .ID_W  (DRAM_ID_W)
  ) dram (
      .clk(clk)
  );

  // Error responses put on the reads and writes of chosen records. A write
  // is marked when its address is taken, and the mark follows it to its own
  // response, because an ID can have two writes outstanding.
  logic [1:0] rresp_seen;
  logic [1:0] bresp_seen;
  logic [DRAM_ADDR_W-1:0] read_error_address;
  bit read_error_armed;
  bit write_error_armed;
  int write_error_record = -1;
  bit write_error_records[int];
  bit write_marks[int][$];
  bit [(1<<DRAM_ID_W)-1:0] read_error_id;
  bit [(1<<DRAM_ID_W)-1:0] write_error_id;

  assign rresp_seen = read_error_id[dram.rid] ? 2'b10 : dram.rresp;
  assign bresp_seen = write_error_id[dram.bid] ? 2'b10 : dram.bresp;

  always @(posedge clk) begin
    if (!rst_n) write_marks.delete();
    if (dram.arvalid && dram.arready && read_error_armed &&
        dram.araddr == read_error_address) begin
      read_error_id[dram.arid] <= 1'b1;
      read_error_armed = 0;
    end
    if (dram.rvalid && dram.rready && dram.rlast) read_error_id[dram.rid] <= 1'b0;
    if (dram.bvalid && dram.bready && write_marks.exists(int'(dram.bid)) &&
        write_marks[int'(dram.bid)].size() != 0) begin
      void'(write_marks[int'(dram.bid)].pop_front());
    end
    if (dram.awvalid && dram.awready) begin
      int record;
      bit mark;
      record = int'((dram.awaddr - flow_table_base) >> 6);
      mark = write_error_armed || write_error_records.exists(record);
      if (mark) write_error_record = record;
      write_error_armed = 0;
      if (write_error_records.exists(record)) write_error_records.delete(record);
      write_marks[int'(dram.awid)].push_back(mark);
    end
    for (int id = 0; id < (1 << DRAM_ID_W); id++) begin
      write_error_id[id] <= write_marks.exists(id) && write_marks[id].size() != 0 &&
          write_marks[id][0];
    end
  end

  mgd_flow_tracker dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .flow_seed          (flow_seed),
      .flow_timeout       (flow_timeout),
      .flow_table_base    (flow_table_base),
      .flow_sweep_interval(flow_sweep_interval),
      .time_ns            (time_ns),
      .index_ready        (index_ready),
      .overload_active    (overload_active),
      .fail_closed        (fail_closed),
      .desc_valid         (desc_valid),
      .desc_ready         (desc_ready),
      .desc               (desc),
      .desc_scan          (desc_scan),
      .flow_desc_valid    (flow_desc_valid),
      .flow_desc_ready    (flow_desc_ready),
      .flow_desc          (flow_desc),
      .carry_read_valid   (carry_read_valid),
      .carry_read_ready   (carry_read_ready),
      .carry_read_flow    (carry_read_flow),
      .carry_read_id      (carry_read_id),
      .carry_resp_valid   (carry_resp_valid),
      .carry_resp_id      (carry_resp_id),
      .carry_resp         (carry_resp),
      .carry_write_valid  (carry_write_valid),
      .carry_write_id     (carry_write_id),
      .carry_write_tag    (carry_write_tag),
      .carry_write        (carry_write),
      .carry_ack_valid    (carry_ack_valid),
      .carry_ack_id       (carry_ack_id),
      .carry_ack_tag      (carry_ack_tag),
      .carry_ack_flow     (carry_ack_flow),
      .completion_valid   (completion_valid),
      .completion_ready   (completion_ready),
      .completion         (completion),
      .result_valid       (result_valid),
      .result             (result),
      .notice_valid       (notice_valid),
      .notice_id          (notice_id),
      .dram_awid          (dram.awid),
      .dram_awaddr        (dram.awaddr),
      .dram_awlen         (dram.awlen),
      .dram_awsize        (dram.awsize),
      .dram_awburst       (dram.awburst),
      .dram_awvalid       (dram.awvalid),
      .dram_awready       (dram.awready),
      .dram_wdata         (dram.wdata),
      .dram_wstrb         (dram.wstrb),
      .dram_wlast         (dram.wlast),
      .dram_wvalid        (dram.wvalid),
      .dram_wready        (dram.wready),
      .dram_bid           (dram.bid),
      .dram_bresp         (bresp_seen),
      .dram_bvalid        (dram.bvalid),
      .dram_bready        (dram.bready),
      .dram_arid          (dram.arid),
      .dram_araddr        (dram.araddr),
      .dram_arlen         (dram.arlen),
      .dram_arsize        (dram.arsize),
      .dram_arburst       (dram.arburst),
      .dram_arvalid       (dram.arvalid),
      .dram_arready       (dram.arready),
      .dram_rid           (dram.rid),
      .dram_rdata         (dram.rdata),
      .dram_rresp         (rresp_seen),
      .dram_rlast         (dram.rlast),
      .dram_rvalid        (dram.rvalid),
      .dram_rready        (dram.rready),
      .count_pulse        (count_pulse)
  );

  tb_axi_mem #(DRAM_DATA_W, DRAM_ADDR_W, DRAM_ID_W) dram_model;

  // Packets and flows of the model
  typedef enum int {
    STEP_OUT,
    STEP_QUEUED,
    STEP_CARRY_READ,
    STEP_SCAN,
    STEP_CARRY_WRITE,
    STEP_HELD,
    STEP_COMPLETE,
    STEP_RESULT,
    STEP_RELEASE,
    STEP_DONE
  } step_e;

  typedef struct {
    int flow;
    pkt_id_t id;
    bit mac_error;
    int tuple_flow;
    int pass_flow;
    bit shed;
    bit shed_drop;
    bit scan;
    bit tcp;
    bit tracked;
    logic [31:0] seq;
    int len;
    bit syn;
    action_e action;
    bit dropped;
    bit hold;
    bit fresh;
    int previous;
    tcp_case_e expected_case;
    step_e step;
    flow_handle_t handle;
    longint out_cycle;
    longint notice_cycle;
    longint ready_cycle;
    carry_t carry_out;
    bit expect_drop_flow;
    bit expect_drop_range;
  } packet_t;

  class flow_model;
    bit exists;
    bit [1:0] tcp_state;
    logic [31:0] expected;
    bit drop_flow;
    bit range_valid;
    logic [31:0] range_start;
    logic [31:0] range_stop;
    bit carry_valid;
    carry_t carry;
    int last_packet = -1;
    int queue[$];
    bit busy;
    bit expired;
    bit read_error;
    bit stale;
    bit seq_started;
    logic [31:0] next_seq;
  endclass

  packet_t packets[int];
  flow_model flows[int];
  int head_owner[CELLS];
  int active_flows[$];
  int completion_queue[$];
  int result_queue[$];
  int release_queue[$];
  int carry_read_queue[$];
  int carry_read_waiting[$];
  int carry_write_queue[$];
  int carry_ack_waiting[$];
  int send_queue[$];
  int live_handle_flow[int];
  int live_handle_count[int];
  longint counts[COUNTERS];
  longint expected_counts[COUNTERS];
  int serial;
  int errors;
  int sent;
  int finished;
  logic [PKT_GEN_W-1:0] head_gen[CELLS];
  logic [CELL_W-1:0] free_heads[$];
  longint slice_last_write[SLICES];
  longint last_progress;
  longint first_send_cycle;
  longint last_out_cycle;
  int reads_at_start;

  // Knobs
  longint unsigned time_offset;
  int desc_percent = 100;
  int ready_percent = 100;
  int notice_delay = 8;
  int scan_cycles = 8;
  bit check_cases = 1;
  bit allow_displaced;
  int restarts_seen;
  bit stopped;
  longint watchdog_cycles = WATCHDOG_CYCLES;
  string test_name;

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", tb_cycle, text);
  endtask

  // Clock, time and watchdog
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  always @(negedge clk) begin
    tb_cycle <= tb_cycle + 1;
    time_ns <= 64'(cycle_time_ns(tb_cycle + 1)) + 64'h0000_0100_0000_0000 + time_offset;
    if (tb_cycle > watchdog_cycles) $fatal(1, "watchdog: %0d cycles", tb_cycle);
    if (rst_n && tb_cycle - last_progress > STALL_LIMIT && !stopped) begin
      $fatal(1, "watchdog: no progress for %0d cycles, %0d packets in the model", STALL_LIMIT,
             packets.size());
    end
  end

  // Flow keys
  function automatic five_tuple_t flow_tuple(int flow);
    five_tuple_t tuple;
    tuple = '0;
    tuple.ipv6 = (flow % 5) == 4;
    if (tuple.ipv6) begin
      tuple.src_ip = {32'h2001_0db8, 32'h0, 32'(flow), 32'h1};
      tuple.dst_ip = {32'h2001_0db8, 64'h0, 32'h2};
    end else begin
      tuple.src_ip = {96'h0, 32'h0a00_0000 + 32'(flow)};
      tuple.dst_ip = {96'h0, 32'hc0a8_0001};
    end
    tuple.src_port = 16'(flow) ^ 16'h8000;
    tuple.dst_port = 16'(80 + flow / 65536);
    tuple.protocol = (flow % 3) == 2 ? 8'd17 : 8'd6;
    return tuple;
  endfunction

  function automatic bit flow_is_tcp(int flow);
    return (flow % 3) != 2;
  endfunction

  function automatic flow_model flow_of(int flow);
    if (!flows.exists(flow)) flows[flow] = new();
    return flows[flow];
  endfunction

  // A packet to send; flow -1 is a packet of a class the tracker does not track
  function automatic int add_packet(int flow, logic [31:0] seq, int len, bit syn, bit scan,
                                    action_e action, bit dropped, bit hold);
    packet_t packet;
    packet.flow = flow;
    packet.tracked = flow >= 0;
    packet.tcp = flow >= 0 && flow_is_tcp(flow);
    packet.seq = seq;
    packet.len = len;
    packet.syn = syn;
    packet.scan = scan && !dropped;
    packet.action = action;
    packet.dropped = dropped;
    packet.hold = hold;
    packet.step = STEP_OUT;
    packet.previous = -1;
    packet.pass_flow = -1;
    packet.shed = 0;
    packet.shed_drop = 0;
    packets[serial] = packet;
    send_queue.push_back(serial);
    serial++;
    return serial - 1;
  endfunction

  // The next in-order segment of a flow
  function automatic int add_next(int flow, int len, action_e action = ACTION_PASS,
                                  bit hold = 0, bit scan = 1);
    flow_model model;
    int packet;
    model = flow_of(flow);
    if (!model.seq_started) begin
      model.seq_started = 1;
      model.next_seq = 32'(flow) * 32'h0001_0003 + 32'hffff_f000;
    end
    packet = add_packet(flow, model.next_seq, len, 0, scan, action, 0, hold);
    model.next_seq = model.next_seq + 32'(len);
    return packet;
  endfunction

  // Model at lookup: runs in per-flow arrival order as packets are sent
  task automatic model_lookup(int number);
    flow_model model;
    packet_t packet;
    packet = packets[number];
    packet.expected_case = TCP_CASE_NONE;
    if (packet.tracked) begin
      model = flow_of(packet.flow);
      packet.fresh = !model.exists;
      packet.previous = model.last_packet;
      if (!model.exists || model.expired || model.read_error || model.stale) begin
        if (model.read_error) expected_counts[CNT_FLOW_READ_ERRORS]++;
        else if (model.stale) expected_counts[CNT_FLOW_STALE_RESTART]++;
        else if (model.expired) expected_counts[CNT_FLOW_TIMEOUTS]++;
        else expected_counts[CNT_FLOW_NEW]++;
        packet.fresh = 1;
        model.exists = 1;
        model.expired = 0;
        model.read_error = 0;
        model.stale = 0;
        model.tcp_state = 0;
        model.drop_flow = 0;
        model.range_valid = 0;
        model.carry_valid = 0;
        packet.previous = -1;
      end
      if (packet.tcp && packet.scan) begin
        logic [31:0] seq_end;
        seq_end = packet.seq + 32'(packet.len);
        if (packet.syn || model.tcp_state == 0) begin
          packet.expected_case = TCP_CASE_INIT;
          model.tcp_state = 1;
          model.expected = seq_end + 32'(packet.syn);
        end else if (packet.seq == model.expected) begin
          packet.expected_case = TCP_CASE_IN_ORDER;
          model.expected = seq_end;
        end else if (seq_after(packet.seq, model.expected)) begin
          packet.expected_case = TCP_CASE_GAP;
          model.expected = seq_end;
        end else if (seq_after(seq_end, model.expected)) begin
          packet.expected_case = TCP_CASE_OVERLAP;
          model.expected = seq_end;
        end else begin
          packet.expected_case = TCP_CASE_RETRANSMIT;
        end
      end
      model.last_packet = number;
      expected_counts[CNT_FLOW_LOOKUPS]++;
      case (packet.expected_case)
        TCP_CASE_INIT: expected_counts[CNT_FLOW_TCP_INIT]++;
        TCP_CASE_IN_ORDER: expected_counts[CNT_FLOW_TCP_IN_ORDER]++;
        TCP_CASE_GAP: expected_counts[CNT_TCP_GAP]++;
        TCP_CASE_OVERLAP: expected_counts[CNT_TCP_OVERLAP]++;
        TCP_CASE_RETRANSMIT: expected_counts[CNT_TCP_RETRANSMIT]++;
        default: ;
      endcase
    end
    packets[number] = packet;
  endtask

  function automatic bit seq_after(logic [31:0] a, logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return difference != 0 && !difference[31];
  endfunction

  // Packet [seq, seq + length) against the range [start, stop), modulo 2^32
  function automatic bit overlaps(logic [31:0] seq, int length, logic [31:0] start,
                                  logic [31:0] stop);
    return length != 0 && ((seq - start) < (stop - start) || (start - seq) < 32'(length));
  endfunction

  function automatic bit earlier(logic [31:0] a, logic [31:0] b);
    logic [31:0] difference;
    difference = a - b;
    return difference[31];
  endfunction

  // A dropped segment widens the range to the hull of both, or replaces it
  // when that hull reaches 2^31 bytes
  task automatic add_dropped(flow_model model, logic [31:0] seq, int length);
    logic [31:0] seq_stop;
    logic [31:0] start;
    logic [31:0] stop;
    logic [31:0] span;
    seq_stop = seq + 32'(length);
    start = seq;
    stop = seq_stop;
    if (model.range_valid) begin
      start = earlier(seq, model.range_start) ? seq : model.range_start;
      stop = earlier(model.range_stop, seq_stop) ? seq_stop : model.range_stop;
      span = stop - start;
      if (span[31]) begin
        start = seq;
        stop = seq_stop;
      end
    end
    model.range_valid = 1;
    model.range_start = start;
    model.range_stop = stop;
  endtask

  // Model at completion, in flow order
  task automatic model_completion(int number);
    flow_model model;
    packet_t packet;
    bit verdict_drop;
    packet = packets[number];
    packet.expect_drop_flow = 0;
    packet.expect_drop_range = 0;
    if (packet.tracked) begin
      model = flow_of(packet.flow);
      verdict_drop = packet.action == ACTION_DROP || packet.action == ACTION_DROP_FLOW;
      packet.expect_drop_flow = model.drop_flow;
      packet.expect_drop_range = packet.tcp && model.range_valid &&
          overlaps(packet.seq, packet.len, model.range_start, model.range_stop);
      if (!packet.dropped && !verdict_drop) begin
        if (packet.expect_drop_flow) expected_counts[CNT_DROP_FLOW]++;
        else if (packet.expect_drop_range) expected_counts[CNT_TCP_DROPPED_RESEND]++;
      end
      if (!packet.dropped && packet.action == ACTION_DROP_FLOW) model.drop_flow = 1;
      if (!packet.dropped && verdict_drop && packet.tcp && packet.len != 0) begin
        add_dropped(model, packet.seq, packet.len);
      end
    end
    packets[number] = packet;
  endtask

  function automatic pkt_desc_t make_desc(int number);
    pkt_desc_t value;
    packet_t packet;
    packet = packets[number];
    value = '0;
    value.id = packet.id;
    value.pkt_class = packet.tracked ? (packet.tcp ? CLASS_TCP : CLASS_UDP) : CLASS_NOT_L4;
    value.tuple = packet.tracked ? flow_tuple(packet.flow) : flow_tuple(number);
    if (packet.mac_error) begin
      value.pkt_class = CLASS_MAC_ERROR;
      value.tuple = flow_tuple(packet.tuple_flow);
    end
    // A tracked class that the model expects to pass untracked
    if (packet.pass_flow >= 0) begin
      value.pkt_class = flow_is_tcp(packet.pass_flow) ? CLASS_TCP : CLASS_UDP;
      value.tuple = flow_tuple(packet.pass_flow);
    end
    value.payload_len = PKT_LEN_W'(packet.len);
    value.pkt_len = PKT_LEN_W'(packet.len + 54);
    value.payload_offset = 14'd54;
    value.tcp_seq = packet.seq;
    value.tcp_flags = packet.syn ? 8'h02 : 8'h10;
    value.timestamp = time_ns;
    return value;
  endfunction

  function automatic carry_t random_carry(int number);
    carry_t value;
    value = '0;
    value.valid = 1'b1;
    value.bytes = 24'($urandom);
    value.byte_count = 2'(1 + $urandom_range(2));
    value.next_seq = packets[number].seq + 32'(packets[number].len);
    value.image_gen = 16'(number);
    for (int lane = 0; lane < LANES; lane++) begin
      value.lanes[lane].state = STATE_W'($urandom);
      value.lanes[lane].last_chunk = CHUNK_ADDR_W'($urandom);
      value.lanes[lane].last_chunk_valid = 1'($urandom);
    end
    return value;
  endfunction

  // Reset of the model side
  task automatic clear_model();
    packets.delete();
    flows.delete();
    active_flows.delete();
    completion_queue.delete();
    result_queue.delete();
    release_queue.delete();
    carry_read_queue.delete();
    carry_read_waiting.delete();
    carry_write_queue.delete();
    carry_ack_waiting.delete();
    send_queue.delete();
    live_handle_flow.delete();
    live_handle_count.delete();
    free_heads.delete();
    for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
      head_owner[cell_index] = -1;
      free_heads.push_back(CELL_W'(cell_index));
    end
    for (int slice = 0; slice < SLICES; slice++) slice_last_write[slice] = 0;
    sent = 0;
    finished = 0;
    for (int index = 0; index < COUNTERS; index++) begin
      counts[index] = 0;
      expected_counts[index] = 0;
    end
  endtask

  // Output of the tracker
  task automatic take_flow_desc();
    int number;
    packet_t packet;
    number = head_owner[flow_desc.desc.id.head];
    if (number < 0 || !packets.exists(number) || packets[number].id != flow_desc.desc.id) begin
      fail($sformatf("flow descriptor for unknown packet %0h", flow_desc.desc.id));
      return;
    end
    packet = packets[number];
    if (packet.step != STEP_OUT) fail($sformatf("packet %0d leaves twice", number));
    if (flow_desc.tracked !== packet.tracked) begin
      fail($sformatf("packet %0d tracked %0d, expected %0d", number, flow_desc.tracked,
                     packet.tracked));
    end
    if (flow_desc.scan !== packet.scan) fail($sformatf("packet %0d scan flag lost", number));
    if (flow_desc.overload !== packet.shed || flow_desc.overload_drop !== packet.shed_drop) begin
      fail($sformatf("packet %0d overload %0d drop %0d, expected %0d %0d", number,
                     flow_desc.overload, flow_desc.overload_drop, packet.shed, packet.shed_drop));
    end
    // A displaced flow restarts as new: accepted only for a flow with nothing in flight and
    // nothing sent behind this packet, and the model restarts with it
    if (packet.tracked && allow_displaced && !packet.fresh &&
        flow_desc.tcp_case == TCP_CASE_INIT && packet.expected_case != TCP_CASE_INIT &&
        !flow_desc.pred_valid && flow_of(packet.flow).last_packet == number &&
        (packet.previous < 0 || !packets.exists(packet.previous) ||
         packets[packet.previous].step == STEP_DONE)) begin
      flow_model model;
      model = flow_of(packet.flow);
      restarts_seen++;
      model.drop_flow = 0;
      model.range_valid = 0;
      model.carry_valid = 0;
      model.tcp_state = 1;
      model.expected = packet.seq + 32'(packet.len);
      expected_counts[CNT_FLOW_TCP_INIT]++;
      case (packet.expected_case)
        TCP_CASE_IN_ORDER: expected_counts[CNT_FLOW_TCP_IN_ORDER]--;
        TCP_CASE_GAP: expected_counts[CNT_TCP_GAP]--;
        TCP_CASE_OVERLAP: expected_counts[CNT_TCP_OVERLAP]--;
        TCP_CASE_RETRANSMIT: expected_counts[CNT_TCP_RETRANSMIT]--;
        default: ;
      endcase
      expected_counts[CNT_FLOW_NEW]++;
      packet.expected_case = TCP_CASE_INIT;
      packet.previous = -1;
      packets[number] = packet;
    end
    if (packet.tracked && check_cases) begin
      if (flow_desc.tcp_case != packet.expected_case) begin
        fail($sformatf("packet %0d flow %0d seq %0h: TCP case %s, expected %s", number,
                       packet.flow, packet.seq, flow_desc.tcp_case.name(),
                       packet.expected_case.name()));
      end
      if (flow_desc.carry_in_use !== (packet.expected_case == TCP_CASE_IN_ORDER)) begin
        fail($sformatf("packet %0d carry-in %0d", number, flow_desc.carry_in_use));
      end
      if (flow_desc.carry_out_en !== (packet.expected_case inside {TCP_CASE_INIT,
          TCP_CASE_IN_ORDER, TCP_CASE_GAP, TCP_CASE_OVERLAP})) begin
        fail($sformatf("packet %0d carry-out %0d", number, flow_desc.carry_out_en));
      end
    end
    if (packet.tracked) begin
      int previous;
      previous = packet.previous;
      if (previous >= 0 && packets.exists(previous) && packets[previous].step == STEP_OUT) begin
        fail($sformatf("packet %0d of flow %0d leaves ahead of packet %0d", number, packet.flow,
                       previous));
      end
      // Predecessor: the flow's previous packet, unless it was already released
      if (flow_desc.pred_valid) begin
        if (previous < 0) begin
          fail($sformatf("packet %0d has a link but no predecessor", number));
        end else if (packets.exists(previous) && packets[previous].id != flow_desc.pred) begin
          fail($sformatf("packet %0d links to %0h, expected %0h", number, flow_desc.pred,
                         packets[previous].id));
        end else if (packets.exists(previous) && packets[previous].step == STEP_DONE &&
                     packets[previous].notice_cycle < tb_cycle - 12) begin
          fail($sformatf("packet %0d links to a packet released at %0d", number,
                         packets[previous].notice_cycle));
        end
      end else if (previous >= 0 && packets.exists(previous) &&
                   packets[previous].step != STEP_DONE) begin
        fail($sformatf("packet %0d has no link while %0d is in flight", number, previous));
      end
      // Flow handle: one per live flow
      if (previous >= 0 && packets.exists(previous) && packets[previous].step != STEP_DONE &&
          packets[previous].handle != flow_desc.flow) begin
        fail($sformatf("packet %0d flow handle %0d, its flow holds %0d", number, flow_desc.flow,
                       packets[previous].handle));
      end
      if (live_handle_count.exists(int'(flow_desc.flow)) &&
          live_handle_count[int'(flow_desc.flow)] > 0 &&
          live_handle_flow[int'(flow_desc.flow)] != packet.flow) begin
        fail($sformatf("flow handle %0d shared by flows %0d and %0d", flow_desc.flow,
                       live_handle_flow[int'(flow_desc.flow)], packet.flow));
      end
      live_handle_flow[int'(flow_desc.flow)] = packet.flow;
      if (!live_handle_count.exists(int'(flow_desc.flow))) live_handle_count[int'(flow_desc.flow)] = 0;
      live_handle_count[int'(flow_desc.flow)]++;
      packet.handle = flow_desc.flow;
      packet.step = STEP_QUEUED;
      packets[number] = packet;
      flow_of(packet.flow).queue.push_back(number);
      if (!flow_of(packet.flow).busy) begin
        flow_of(packet.flow).busy = 1;
        active_flows.push_back(packet.flow);
      end
    end else begin
      packet.step = STEP_COMPLETE;
      packets[number] = packet;
      completion_queue.push_back(number);
    end
    packet = packets[number];
    packet.out_cycle = tb_cycle;
    packets[number] = packet;
    last_out_cycle = tb_cycle;
    last_progress = tb_cycle;
  endtask

  // Per-flow progress: carry read, scan, carry write, completion, one packet at a time
  task automatic advance_flows();
    int keep[$];
    foreach (active_flows[index]) begin
      int flow;
      flow_model model;
      int number;
      packet_t packet;
      flow = active_flows[index];
      model = flow_of(flow);
      if (model.queue.size() == 0) begin
        model.busy = 0;
        continue;
      end
      keep.push_back(flow);
      number = model.queue[0];
      packet = packets[number];
      case (packet.step)
        STEP_QUEUED: begin
          if (packet.scan && packet.expected_case == TCP_CASE_IN_ORDER) begin
            packet.step = STEP_CARRY_READ;
            carry_read_queue.push_back(number);
          end else if (packet.scan) begin
            packet.step = STEP_SCAN;
            packet.ready_cycle = tb_cycle + $urandom_range(scan_cycles);
          end else begin
            packet.step = STEP_HELD;
          end
        end
        STEP_SCAN: begin
          if (tb_cycle >= packet.ready_cycle) begin
            if (packet.tracked && (packet.expected_case inside {TCP_CASE_INIT,
                TCP_CASE_IN_ORDER, TCP_CASE_GAP, TCP_CASE_OVERLAP})) begin
              packet.step = STEP_CARRY_WRITE;
              packet.carry_out = random_carry(number);
              carry_write_queue.push_back(number);
            end else begin
              packet.step = STEP_HELD;
            end
          end
        end
        STEP_HELD: begin
          if (!packet.hold) begin
            packet.step = STEP_COMPLETE;
            model.queue.pop_front();
            completion_queue.push_back(number);
          end
        end
        default: ;
      endcase
      packets[number] = packet;
    end
    active_flows = keep;
  endtask

  task automatic release_held(int number);
    packet_t packet;
    packet = packets[number];
    packet.hold = 0;
    packets[number] = packet;
  endtask

  // Sampling and driving, once per rising edge
  bit in_reset;
  int carry_read_turn;

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      desc_valid <= 1'b0;
      carry_read_valid <= 1'b0;
      carry_write_valid <= '0;
      completion_valid <= 1'b0;
      notice_valid <= 1'b0;
      flow_desc_ready <= 1'b0;
    end else begin
      // Counters
      for (int index = 0; index < COUNTERS; index++) begin
        if (count_pulse[index]) counts[index]++;
      end

      // Descriptor accepted
      if (desc_valid && desc_ready) begin
        sent++;
        last_progress = tb_cycle;
        if (first_send_cycle < 0) first_send_cycle = tb_cycle;
        void'(send_queue.pop_front());
      end
      if (!desc_valid || desc_ready) begin
        if (send_queue.size() > 0 && !stopped && free_heads.size() > 0 &&
            $urandom_range(99) < desc_percent) begin
          int number;
          packet_t packet;
          logic [CELL_W-1:0] head;
          number = send_queue[0];
          head = free_heads.pop_front();
          head_gen[head] = head_gen[head] + 1'b1;
          packet = packets[number];
          packet.id = '{gen: head_gen[head], head: head};
          packets[number] = packet;
          head_owner[head] = number;
          model_lookup(number);
          desc_valid <= 1'b1;
          desc <= make_desc(number);
          desc_scan <= packets[number].scan || packets[number].shed;
        end else begin
          desc_valid <= 1'b0;
        end
      end

      // Flow descriptors
      if (flow_desc_valid && flow_desc_ready) take_flow_desc();
      flow_desc_ready <= $urandom_range(99) < ready_percent;

      // Carry reads, one outstanding per packet
      if (carry_read_valid && carry_read_ready) begin
        carry_read_waiting.push_back(carry_read_queue.pop_front());
      end
      if (carry_read_queue.size() > 0) begin
        carry_read_valid <= 1'b1;
        carry_read_flow <= packets[carry_read_queue[0]].handle;
        carry_read_id <= packets[carry_read_queue[0]].id;
      end else begin
        carry_read_valid <= 1'b0;
      end
      if (carry_resp_valid) begin
        int number;
        packet_t packet;
        flow_model model;
        number = carry_read_waiting.pop_front();
        packet = packets[number];
        model = flow_of(packet.flow);
        if (carry_resp_id != packet.id) fail("carry response out of order");
        if (model.carry_valid && carry_resp !== model.carry) begin
          fail($sformatf("packet %0d flow %0d: carry read differs from the last carry write",
                         number, packet.flow));
        end else if (!model.carry_valid && carry_resp.valid) begin
          fail($sformatf("packet %0d flow %0d: carry valid with no carry write", number,
                         packet.flow));
        end
        packet.step = STEP_SCAN;
        packet.ready_cycle = tb_cycle + $urandom_range(scan_cycles);
        packets[number] = packet;
      end

      // Carry writes: at most one per slice every SLICES cycles
      carry_write_valid <= '0;
      if (carry_write_queue.size() > 0) begin
        int number;
        int slice;
        number = carry_write_queue[0];
        slice = packets[number].flow % SLICES;
        if (tb_cycle - slice_last_write[slice] > SLICES) begin
          void'(carry_write_queue.pop_front());
          slice_last_write[slice] = tb_cycle;
          carry_write_valid[slice] <= 1'b1;
          carry_write_id[slice] <= packets[number].id;
          carry_write_tag[slice] <= job_tag_t'(number);
          carry_write[slice] <= packets[number].carry_out;
          carry_ack_waiting.push_back(number);
        end
      end
      if (carry_ack_valid) begin
        int found;
        found = -1;
        foreach (carry_ack_waiting[index]) begin
          if (packets[carry_ack_waiting[index]].id == carry_ack_id) found = index;
        end
        if (found < 0) begin
          fail($sformatf("carry acknowledge for unknown packet %0h", carry_ack_id));
        end else begin
          int number;
          packet_t packet;
          flow_model model;
          number = carry_ack_waiting[found];
          carry_ack_waiting.delete(found);
          packet = packets[number];
          model = flow_of(packet.flow);
          if (carry_ack_flow != packet.handle) fail("carry acknowledge names another flow");
          if (carry_ack_tag != job_tag_t'(number)) fail("carry acknowledge returns another job's tag");
          model.carry_valid = 1;
          model.carry = packet.carry_out;
          packet.step = STEP_HELD;
          packets[number] = packet;
        end
      end

      advance_flows();

      // Completions in flow order, results in completion order
      if (completion_valid && completion_ready) begin
        int number;
        number = completion_queue.pop_front();
        model_completion(number);
        result_queue.push_back(number);
      end
      if (completion_queue.size() > 0 && $urandom_range(3) != 0) begin
        packet_t packet;
        packet = packets[completion_queue[0]];
        completion_valid <= 1'b1;
        completion <= '{id: packet.id, action: packet.action, dropped: packet.dropped,
                        tag: FLOW_TAG_W'(completion_queue[0])};
      end else begin
        completion_valid <= 1'b0;
      end
      if (result_valid) begin
        int number;
        packet_t packet;
        number = result_queue.pop_front();
        packet = packets[number];
        if (result.id != packet.id || result.tag != FLOW_TAG_W'(number)) begin
          fail("result out of order");
        end else if (result.drop_flow !== packet.expect_drop_flow ||
                     result.drop_range !== packet.expect_drop_range) begin
          fail($sformatf("packet %0d flow %0d: result drop-flow %0d range %0d, expected %0d %0d",
                         number, packet.flow, result.drop_flow, result.drop_range,
                         packet.expect_drop_flow, packet.expect_drop_range));
        end
        packet.step = STEP_RELEASE;
        packet.ready_cycle = tb_cycle + $urandom_range(notice_delay);
        packets[number] = packet;
        release_queue.push_back(number);
      end

      // Release notices, in flow order because completions are
      notice_valid <= 1'b0;
      if (release_queue.size() > 0 && tb_cycle >= packets[release_queue[0]].ready_cycle) begin
        int number;
        packet_t packet;
        number = release_queue.pop_front();
        packet = packets[number];
        notice_valid <= 1'b1;
        notice_id <= packet.id;
        packet.step = STEP_DONE;
        packet.notice_cycle = tb_cycle + 1;
        packets[number] = packet;
        if (packet.tracked) live_handle_count[int'(packet.handle)]--;
        free_heads.push_back(packet.id.head);
        finished++;
        last_progress = tb_cycle;
      end
    end
  end

  // Reset for a number of cycles, with every model queue cleared
  task automatic apply_reset(int cycles);
    in_reset = 1;
    rst_n <= 1'b0;
    dram_model.flush();
    repeat (cycles) @(posedge clk);
    clear_model();
    rst_n <= 1'b1;
    in_reset = 0;
    last_progress = tb_cycle;
    wait (index_ready);
    @(posedge clk);
  endtask

  task automatic wait_done(int limit = 400_000);
    longint start;
    start = tb_cycle;
    while ((send_queue.size() > 0 || finished < sent || packets.size() > finished) &&
           tb_cycle - start < limit) begin
      @(posedge clk);
      if (send_queue.size() == 0 && finished == sent && sent > 0) break;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic check_counter(int index, string name);
    if (counts[index] != expected_counts[index]) begin
      fail($sformatf("counter %s (%0d) is %0d, expected %0d", name, index, counts[index],
                     expected_counts[index]));
    end
  endtask

  task automatic check_counters();
    check_counter(CNT_FLOW_LOOKUPS, "FLOW_LOOKUPS");
    check_counter(CNT_FLOW_NEW, "FLOW_NEW");
    check_counter(CNT_FLOW_TIMEOUTS, "FLOW_TIMEOUTS");
    check_counter(CNT_FLOW_TCP_INIT, "FLOW_TCP_INIT");
    check_counter(CNT_FLOW_TCP_IN_ORDER, "FLOW_TCP_IN_ORDER");
    check_counter(CNT_TCP_GAP, "FLOW_TCP_GAP");
    check_counter(CNT_TCP_OVERLAP, "FLOW_TCP_OVERLAP");
    check_counter(CNT_TCP_RETRANSMIT, "FLOW_TCP_RETRANSMIT");
    check_counter(CNT_DROP_FLOW, "FLOW_DROP_FLOW");
    check_counter(CNT_TCP_DROPPED_RESEND, "FLOW_DROP_RETRANSMIT");
    check_counter(CNT_FLOW_READ_ERRORS, "FLOW_READ_ERRORS");
    check_counter(CNT_FLOW_WRITE_ERRORS, "FLOW_WRITE_ERRORS");
    check_counter(CNT_FLOW_STALE_RESTART, "FLOW_STALE_RESTART");
    if (counts[CNT_FLOW_STALE_GEN] != 0) fail("stale generation at completion");
    if (dram_model.errors != 0) fail($sformatf("DRAM model reports %0d errors", dram_model.errors));
  endtask

  // Table sweep monitor. Every record the sweep frees must have no packet in
  // flight in the model, no cache entry and no write on the DRAM bus without
  // its response. The writes are followed here on the AXI channels, apart
  // from the tracker's own bookkeeping.
  // Writes of one ID are answered in order
  int writes_open[int][$];
  int swept_flows[$];
  longint sweep_frees;
  longint sweep_lock_waits;
  longint sweep_writeback_waits;
  longint sweep_touched;
  longint stash_moves;
  bit sweep_debug = $test$plusargs("sweep_debug");
  int near_forwards;
  int far_forwards;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes_open.delete();
    end else begin
      if (dram.bvalid && dram.bready && writes_open.exists(int'(dram.bid))) begin
        void'(writes_open[int'(dram.bid)].pop_front());
      end
      if (dram.awvalid && dram.awready) begin
        writes_open[int'(dram.awid)].push_back(int'((dram.awaddr - flow_table_base) >> 6));
      end
      if (dut.u_index.free_state_q == 2'd1 && dut.u_index.row_in_i2) sweep_lock_waits++;
      if (dut.u_sweep.state_q == 3'd5 && dut.u_sweep.writeback_busy_q &&
          !dut.u_sweep.cached_q) begin
        sweep_writeback_waits++;
      end
      if (dut.u_sweep.state_q == 3'd4 && dut.u_sweep.touched_q) sweep_touched++;
      if (dut.u_side.next_range && dut.u_side.range_near_q) near_forwards++;
      if (dut.u_side.next_range && dut.u_side.range_far_q && !dut.u_side.range_near_q) begin
        far_forwards++;
      end
      if (dut.u_index.sweep_commit) begin
        int record;
        record = int'(dut.u_index.probe_entry_q.record);
        sweep_frees++;
        if (sweep_debug) begin
          $display("cycle %0d: sweep frees record %0d (right %0d row %0d slot %0d)", tb_cycle,
                   record, dut.u_index.sweep_right, dut.u_index.sweep_row, dut.u_index.sweep_slot);
        end
        if (dut.u_index.move_found_q) stash_moves++;
        foreach (writes_open[id, index]) begin
          if (writes_open[id][index] == record) begin
            fail($sformatf("record %0d freed with its write-back unanswered", record));
          end
        end
        for (int way = 0; way < FLOW_WAYS; way++) begin
          int entry;
          entry = (record % FLOW_SETS) * FLOW_WAYS + way;
          if (dut.u_cache.u_tags.u_flow_tags_chk.valid_q[entry] &&
              int'(dut.u_cache.u_tags.u_flow_tags_chk.tag_q[entry]) == record / FLOW_SETS) begin
            fail($sformatf("record %0d freed while cached", record));
          end
        end
        if (live_handle_count.exists(record) && live_handle_count[record] > 0) begin
          fail($sformatf("record %0d of flow %0d freed with packets in flight", record,
                         live_handle_flow[record]));
        end
        if (live_handle_flow.exists(record)) swept_flows.push_back(live_handle_flow[record]);
      end
    end
  end

  `include "tb_flow_cases.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($urandom(seed));
    tb_cycle = 0;
    last_progress = 0;
    first_send_cycle = -1;
    rst_n = 1'b1;
    in_reset = 1;
    #1 rst_n = 1'b0;
    flow_seed[0] = 32'h1234_5678 ^ 32'(seed);
    flow_seed[1] = 32'h9abc_def0 + 32'(seed);
    flow_seed[2] = 32'h0f1e_2d3c;
    flow_timeout = 0;
    flow_table_base = 40'h10_0000_0000;
    flow_sweep_interval = 64;
    desc_valid = 1'b0;
    desc = '0;
    desc_scan = 1'b0;
    carry_read_valid = 1'b0;
    carry_read_flow = '0;
    carry_read_id = '0;
    carry_write_valid = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      carry_write_id[slice] = '0;
      carry_write_tag[slice] = '0;
      carry_write[slice] = '0;
    end
    completion_valid = 1'b0;
    completion = '0;
    notice_valid = 1'b0;
    notice_id = '0;
    for (int cell_index = 0; cell_index < CELLS; cell_index++) head_gen[cell_index] = '0;
    clear_model();
    dram_model = new("dram", dram);
    void'($value$plusargs("write_delay=%d", dram_model.write_response_delay));
    void'($value$plusargs("read_latency=%d", dram_model.read_latency));
    fork
      dram_model.run();
    join_none
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 0;

    // The index clear at full size takes longer than the stall limit
    stopped = 1;
    wait (index_ready);
    stopped = 0;
    last_progress = tb_cycle;
    @(posedge clk);
    run_case(test_name);
    check_counters();
    if (errors == 0) begin
      $display("flow tracker %s: %0d packets, %0d DRAM reads, %0d writes, %0d cycles", test_name, sent,
               dram_model.reads, dram_model.writes, tb_cycle);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
