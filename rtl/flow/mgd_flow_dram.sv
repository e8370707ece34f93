// DRAM side of the context cache: the miss table with one AXI read ID per
// miss, the pending-write table and the fill queue. A write-back holds its
// table entry until its response, with up to two writes outstanding on each
// AXI write ID. A new miss spends one cycle in a check state, where its record
// is compared with the pending-write table, and a miss on a record whose
// write-back has no response yet waits for that response, because AXI does
// not order a read behind a write. A bit per record remembers a write-back
// answered with an error, and a miss on such a record is filled as untrusted.
module mgd_flow_dram
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [  DRAM_ADDR_W-1:0] table_base,
    // Miss allocation from the cache stage
    output logic                             miss_free,
    output logic         [       MISS_W-1:0] miss_free_index,
    input  logic         [FLOW_RECORD_W-1:0] miss_query,
    output logic         [       MISS_W-1:0] miss_of_record,
    input  logic                             miss_alloc,
    input  logic         [FLOW_RECORD_W-1:0] miss_alloc_record,
    input  logic         [      ENTRY_W-1:0] miss_alloc_entry,
    input  logic                             miss_release,
    input  logic         [       MISS_W-1:0] miss_release_index,
    // Fills, one record at a time
    output logic                             fill_valid,
    output logic                             fill_error,
    output logic                             fill_stale,
    output logic         [       MISS_W-1:0] fill_miss,
    output logic         [      ENTRY_W-1:0] fill_entry,
    output flow_record_t                     fill_record,
    input  logic                             fill_take,
    // Write-backs: an entry is reserved with the record, the data follows
    output logic                             writeback_free,
    input  logic                             writeback_reserve,
    input  logic         [FLOW_RECORD_W-1:0] writeback_record,
    input  logic                             writeback_data_valid,
    input  flow_record_t                     writeback_data,
    input  logic         [FLOW_RECORD_W-1:0] busy_query,
    output logic                             busy_result,
    input  logic         [FLOW_RECORD_W-1:0] sweep_query,
    output logic                             sweep_busy,
    output logic         [         MISS_W:0] misses_open,
    // DRAM AXI4 master
    output logic         [    DRAM_ID_W-1:0] dram_awid,
    output logic         [  DRAM_ADDR_W-1:0] dram_awaddr,
    output logic         [              7:0] dram_awlen,
    output logic         [              2:0] dram_awsize,
    output logic         [              1:0] dram_awburst,
    output logic                             dram_awvalid,
    input  logic                             dram_awready,
    output logic         [  DRAM_DATA_W-1:0] dram_wdata,
    output logic         [DRAM_DATA_W/8-1:0] dram_wstrb,
    output logic                             dram_wlast,
    output logic                             dram_wvalid,
    input  logic                             dram_wready,
    output logic                             write_error,
    input  logic         [    DRAM_ID_W-1:0] dram_bid,
    input  logic         [              1:0] dram_bresp,
    input  logic                             dram_bvalid,
    output logic                             dram_bready,
    output logic         [    DRAM_ID_W-1:0] dram_arid,
    output logic         [  DRAM_ADDR_W-1:0] dram_araddr,
    output logic         [              7:0] dram_arlen,
    output logic         [              2:0] dram_arsize,
    output logic         [              1:0] dram_arburst,
    output logic                             dram_arvalid,
    input  logic                             dram_arready,
    input  logic         [    DRAM_ID_W-1:0] dram_rid,
    input  logic         [  DRAM_DATA_W-1:0] dram_rdata,
    input  logic         [              1:0] dram_rresp,
    input  logic                             dram_rlast,
    input  logic                             dram_rvalid,
    output logic                             dram_rready
);

  // Response channels open the cycle after reset ends, so that nothing is
  // accepted while the miss table is in reset
  logic response_ready_q;
  logic read_data_take;
  logic write_response_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_ready_q <= 1'b0;
    end else begin
      response_ready_q <= 1'b1;
    end
  end

  // The table base is a static setting, registered so that the address adders
  // start at flops
  logic [DRAM_ADDR_W-1:0] table_base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_base_q <= '0;
    end else begin
      table_base_q <= table_base;
    end
  end

  assign read_data_take = dram_rvalid && response_ready_q;
  assign write_response_take = dram_bvalid && response_ready_q;
  assign write_error = write_response_take && dram_bresp != 2'b00;

  localparam int unsigned SLOTS = FLOW_MISSES;
  localparam int unsigned WRITE_QUEUE = 4;
  localparam int unsigned WRITE_QUEUE_W = $clog2(WRITE_QUEUE);

  typedef enum logic [2:0] {
    MISS_FREE,
    MISS_CHECK,
    MISS_WAIT,
    MISS_READY,
    MISS_READING,
    MISS_FILLED
  } miss_state_e;

  function automatic logic [DRAM_ADDR_W-1:0] record_address(input logic [DRAM_ADDR_W-1:0] base,
                                                            input logic [FLOW_RECORD_W-1:0] record);
    return base + (DRAM_ADDR_W'(record) << $clog2(FLOW_RECORD_BYTES));
  endfunction

  // Pending-write table, two entries for each AXI write ID. Entry {p, id}
  // is written with that ID, and the writes of one ID are answered in the
  // order they were issued, so a response frees the older entry of its ID,
  // which oldest_q points to. A write-back goes to an ID with nothing
  // outstanding if there is one, to spread the writes over the IDs.
  localparam int unsigned WRITE_IDS = 1 << DRAM_ID_W;
  localparam int unsigned PENDING = 2 * WRITE_IDS;
  localparam int unsigned PENDING_W = DRAM_ID_W + 1;

  logic [PENDING-1:0] pending_valid_q;
  logic [FLOW_RECORD_W-1:0] pending_record_q[PENDING];
  logic [WRITE_IDS-1:0] oldest_q;
  logic [PENDING_W-1:0] answered;
  logic pending_free;
  logic [PENDING_W-1:0] pending_next;

  assign answered = {oldest_q[dram_bid], dram_bid};

  always_comb begin
    pending_free = 1'b0;
    pending_next = '0;
    for (int id = WRITE_IDS - 1; id >= 0; id--) begin
      if (!pending_valid_q[{!oldest_q[id], DRAM_ID_W'(id)}]) begin
        pending_free = 1'b1;
        pending_next = {!oldest_q[id], DRAM_ID_W'(id)};
      end
    end
    for (int id = WRITE_IDS - 1; id >= 0; id--) begin
      if (!pending_valid_q[{1'b0, DRAM_ID_W'(id)}] && !pending_valid_q[{1'b1, DRAM_ID_W'(id)}]) begin
        pending_next = {oldest_q[id], DRAM_ID_W'(id)};
      end
    end
  end

  // Record being written back, for displacement, the table sweep and the
  // miss in its check cycle. The check reads the record registered at
  // allocation, so no compare hangs off the cache's decision. A write-back
  // answered in the allocation cycle has left the table by then, and one
  // reserved in that cycle is in it, which can only add a wait.
  logic alloc_q;
  logic [MISS_W-1:0] alloc_miss_q;
  logic [FLOW_RECORD_W-1:0] alloc_record_q;
  logic [PENDING-1:0] pending_match_check;
  logic check_match;
  logic [PENDING_W-1:0] check_wait_entry;
  logic check_wait;

  always_comb begin
    busy_result = 1'b0;
    sweep_busy  = 1'b0;
    for (int entry = 0; entry < PENDING; entry++) begin
      pending_match_check[entry] = pending_valid_q[entry] &&
          pending_record_q[entry] == alloc_record_q;
      if (pending_valid_q[entry] && pending_record_q[entry] == busy_query) begin
        busy_result = 1'b1;
      end
      if (pending_valid_q[entry] && pending_record_q[entry] == sweep_query) begin
        sweep_busy = 1'b1;
      end
    end
  end

  always_comb begin
    check_match = |pending_match_check;
    check_wait_entry = '0;
    for (int entry = 0; entry < PENDING; entry++) begin
      if (pending_match_check[entry]) begin
        check_wait_entry = PENDING_W'(entry);
      end
    end
  end

  // A response in the check cycle itself is compared with the encoded entry,
  // so the response port stays off the table compare
  assign check_wait = check_match && !(write_response_take && answered == check_wait_entry);

  // Write queue: data of reserved entries, in reservation order
  logic [PENDING_W-1:0] reserve_order_q[WRITE_QUEUE];
  flow_record_t write_data_q[WRITE_QUEUE];
  logic [WRITE_QUEUE_W:0] reserve_count_q;
  logic [WRITE_QUEUE_W:0] data_count_q;
  logic [WRITE_QUEUE_W-1:0] reserve_tail_q;
  logic [WRITE_QUEUE_W-1:0] data_tail_q;
  logic [WRITE_QUEUE_W-1:0] head_q;
  logic [WRITE_QUEUE_W:0] aw_issued_q;
  logic w_beat_q;
  logic write_pop;
  flow_record_t head_data;

  assign writeback_free = pending_free && (reserve_count_q < (WRITE_QUEUE_W + 1)'(WRITE_QUEUE));
  assign head_data = write_data_q[head_q];
  assign write_pop = dram_wvalid && dram_wready && dram_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_count_q <= '0;
      data_count_q <= '0;
      reserve_tail_q <= '0;
      data_tail_q <= '0;
      head_q <= '0;
      aw_issued_q <= '0;
      w_beat_q <= 1'b0;
    end else begin
      reserve_count_q <= reserve_count_q + (WRITE_QUEUE_W + 1)'(writeback_reserve)
          - (WRITE_QUEUE_W + 1)'(write_pop);
      data_count_q <= data_count_q + (WRITE_QUEUE_W + 1)'(writeback_data_valid)
          - (WRITE_QUEUE_W + 1)'(write_pop);
      if (writeback_reserve) begin
        reserve_tail_q <= reserve_tail_q + 1'b1;
      end
      if (writeback_data_valid) begin
        data_tail_q <= data_tail_q + 1'b1;
      end
      aw_issued_q <= aw_issued_q + (WRITE_QUEUE_W + 1)'(dram_awvalid && dram_awready)
          - (WRITE_QUEUE_W + 1)'(write_pop);
      if (dram_wvalid && dram_wready) begin
        w_beat_q <= !w_beat_q;
      end
      if (write_pop) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Write-back addresses by queue slot. The adder runs the cycle after the
  // reservation. This is in time because the data of an entry arrives at
  // least a cycle after its reservation, and the address register loads an
  // entry only once its data is queued.
  logic reserve_q;
  logic [WRITE_QUEUE_W-1:0] reserve_slot_q;
  logic [FLOW_RECORD_W-1:0] reserve_record_q;
  logic [DRAM_ADDR_W-1:0] write_address_q[WRITE_QUEUE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= 1'b0;
    end else begin
      reserve_q <= writeback_reserve;
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_reserve) begin
      reserve_slot_q   <= reserve_tail_q;
      reserve_record_q <= writeback_record;
    end
    if (reserve_q) begin
      write_address_q[reserve_slot_q] <= record_address(table_base_q, reserve_record_q);
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_reserve) begin
      reserve_order_q[reserve_tail_q] <= pending_next;
    end
    if (writeback_data_valid) begin
      write_data_q[data_tail_q] <= writeback_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      oldest_q <= '0;
    end else begin
      if (writeback_reserve) begin
        pending_valid_q[pending_next] <= 1'b1;
      end
      if (write_response_take) begin
        pending_valid_q[answered] <= 1'b0;
        oldest_q[dram_bid] <= !oldest_q[dram_bid];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (writeback_reserve) begin
      pending_record_q[pending_next] <= writeback_record;
    end
  end

  // Write address register. It runs ahead of the data beats through the
  // queue, so the next address is out while the current record is written.
  logic aw_valid_q;
  logic [DRAM_ID_W-1:0] aw_id_q;
  logic [DRAM_ADDR_W-1:0] aw_address_q;
  logic [WRITE_QUEUE_W-1:0] aw_pointer;

  assign aw_pointer = head_q + aw_issued_q[WRITE_QUEUE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (dram_awvalid && dram_awready) begin
      aw_valid_q <= 1'b0;
    end else if (data_count_q > aw_issued_q) begin
      aw_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!aw_valid_q) begin
      aw_id_q <= reserve_order_q[aw_pointer][DRAM_ID_W-1:0];
      aw_address_q <= write_address_q[aw_pointer];
    end
  end

  assign dram_awid = aw_id_q;
  assign dram_awaddr = aw_address_q;
  assign dram_awlen = 8'd1;
  assign dram_awsize = 3'd5;
  assign dram_awburst = 2'b01;
  assign dram_awvalid = aw_valid_q;
  assign dram_wdata = w_beat_q ? head_data[511:256] : head_data[255:0];
  assign dram_wstrb = '1;
  assign dram_wlast = w_beat_q;
  assign dram_wvalid = (data_count_q != 0) && (aw_issued_q != 0);
  assign dram_bready = response_ready_q;

  // Miss table
  miss_state_e miss_state_q[SLOTS];
  logic [FLOW_RECORD_W-1:0] miss_record_q[SLOTS];
  logic [ENTRY_W-1:0] miss_entry_q[SLOTS];
  logic [PENDING_W-1:0] miss_wait_entry_q[SLOTS];
  logic [SLOTS-1:0] miss_second_beat_q;
  logic [SLOTS-1:0] miss_error_q;
  logic [MISS_W-1:0] read_index;
  logic read_any;
  logic fill_push;
  logic ar_load;

  always_comb begin
    miss_free = 1'b0;
    miss_free_index = '0;
    read_any = 1'b0;
    read_index = '0;
    misses_open = '0;
    for (int miss = SLOTS - 1; miss >= 0; miss--) begin
      if (miss_state_q[miss] == MISS_FREE) begin
        miss_free = 1'b1;
        miss_free_index = MISS_W'(miss);
      end else begin
        misses_open = misses_open + 1'b1;
      end
      if (miss_state_q[miss] == MISS_READY) begin
        read_any   = 1'b1;
        read_index = MISS_W'(miss);
      end
    end
  end

  // Open miss of a record, for a lookup that joins it
  always_comb begin
    miss_of_record = '0;
    for (int miss = 0; miss < SLOTS; miss++) begin
      if (miss_state_q[miss] != MISS_FREE && miss_record_q[miss] == miss_query) begin
        miss_of_record = MISS_W'(miss);
      end
    end
  end

  assign fill_push = read_data_take && dram_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int miss = 0; miss < SLOTS; miss++) begin
        miss_state_q[miss] <= MISS_FREE;
      end
      miss_second_beat_q <= '0;
      miss_error_q <= '0;
    end else begin
      for (int miss = 0; miss < SLOTS; miss++) begin
        if (miss_state_q[miss] == MISS_WAIT && write_response_take &&
            answered == miss_wait_entry_q[miss]) begin
          miss_state_q[miss] <= MISS_READY;
        end
      end
      if (alloc_q) begin
        miss_state_q[alloc_miss_q] <= check_wait ? MISS_WAIT : MISS_READY;
      end
      if (miss_alloc) begin
        miss_state_q[miss_free_index] <= MISS_CHECK;
      end
      if (ar_load) begin
        miss_state_q[read_index] <= MISS_READING;
      end
      if (read_data_take) begin
        miss_second_beat_q[dram_rid] <= !miss_second_beat_q[dram_rid];
        // An error on either beat marks the whole record
        miss_error_q[dram_rid] <= (miss_second_beat_q[dram_rid] && miss_error_q[dram_rid]) ||
            dram_rresp != 2'b00;
        if (dram_rlast) begin
          miss_state_q[dram_rid] <= MISS_FILLED;
        end
      end
      if (miss_release) begin
        miss_state_q[miss_release_index] <= MISS_FREE;
      end
    end
  end

  // Miss addresses, computed in the check cycle. A miss is read at the
  // earliest the cycle after, so the address is always taken from its slot.
  logic [DRAM_ADDR_W-1:0] miss_address_q[SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
    end else begin
      alloc_q <= miss_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (miss_alloc) begin
      alloc_miss_q   <= miss_free_index;
      alloc_record_q <= miss_alloc_record;
    end
    if (alloc_q) begin
      miss_address_q[alloc_miss_q] <= record_address(table_base_q, alloc_record_q);
    end
  end

  always_ff @(posedge clk) begin
    if (miss_alloc) begin
      miss_record_q[miss_free_index] <= miss_alloc_record;
      miss_entry_q[miss_free_index]  <= miss_alloc_entry;
    end
    if (alloc_q) begin
      miss_wait_entry_q[alloc_miss_q] <= check_wait_entry;
    end
  end

  // Read address register: a miss is marked as read when it is loaded here
  logic ar_valid_q;
  logic [DRAM_ID_W-1:0] ar_id_q;
  logic [DRAM_ADDR_W-1:0] ar_address_q;

  assign ar_load = read_any && (!ar_valid_q || dram_arready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (dram_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id_q <= DRAM_ID_W'(read_index);
      ar_address_q <= miss_address_q[read_index];
    end
  end

  // Stale records. The bit of a record is written by every write response
  // and read when its miss is loaded into the read address register. A miss
  // on a record with a write-back in flight waits for the response, so the
  // bit is settled by then, apart from a response in the cycle before, which
  // is forwarded. The array has no reset: a record reaches DRAM only through a
  // write-back, because installs are dirty, so every bit a miss reads has been
  // written since the index clear.
  logic stale_write_q;
  logic [FLOW_RECORD_W-1:0] stale_write_record_q;
  logic stale_write_value_q;
  logic stale_read_data;
  logic stale_forward_q;
  logic stale_forward_value_q;
  logic stale_capture_q;
  logic [MISS_W-1:0] stale_capture_miss_q;
  logic [SLOTS-1:0] miss_stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_write_q   <= 1'b0;
      stale_capture_q <= 1'b0;
      stale_write_value_q <= 1'b0;
      stale_forward_q <= 1'b0;
      stale_forward_value_q <= 1'b0;
      miss_stale_q <= '0;
    end else begin
      stale_write_q   <= write_response_take;
      stale_capture_q <= ar_load;
      if (write_response_take) begin
        stale_write_value_q <= dram_bresp != 2'b00;
      end
      if (ar_load) begin
        stale_forward_q <= stale_write_q && stale_write_record_q == miss_record_q[read_index];
        stale_forward_value_q <= stale_write_value_q;
      end
      if (stale_capture_q) begin
        miss_stale_q[stale_capture_miss_q] <= stale_forward_q ? stale_forward_value_q
            : stale_read_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_response_take) begin
      stale_write_record_q <= pending_record_q[answered];
    end
    if (ar_load) begin
      stale_capture_miss_q <= read_index;
    end
  end

  mgd_ram_1r1w #(
      .DEPTH(FLOW_RECORDS),
      .WIDTH(1)
  ) u_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (ar_load),
      .read_addr (miss_record_q[read_index]),
      .read_data (stale_read_data),
      .write_en  (stale_write_q),
      .write_addr(stale_write_record_q),
      .write_data(stale_write_value_q)
  );

  assign dram_arid = ar_id_q;
  assign dram_araddr = ar_address_q;
  assign dram_arlen = 8'd1;
  assign dram_arsize = 3'd5;
  assign dram_arburst = 2'b01;
  assign dram_arvalid = ar_valid_q;
  assign dram_rready = response_ready_q;

  // Fill data, one RAM per beat
  logic [DRAM_DATA_W-1:0] beat_data[2];
  logic fill_read;
  logic [MISS_W-1:0] fill_queue_q[SLOTS];
  logic [MISS_W:0] fill_count_q;
  logic [MISS_W-1:0] fill_head_q;
  logic [MISS_W-1:0] fill_tail_q;
  logic fill_loaded_q;
  logic fill_valid_q;
  logic [MISS_W-1:0] fill_miss_q;
  logic fill_error_q;
  logic fill_stale_q;

  for (genvar beat = 0; beat < 2; beat++) begin : g_beat
    mgd_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH(DRAM_DATA_W)
    ) u_beat (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (fill_read),
        .read_addr (fill_queue_q[fill_head_q]),
        .read_data (beat_data[beat]),
        .write_en  (read_data_take && (miss_second_beat_q[dram_rid] == 1'(beat))),
        .write_addr(MISS_W'(dram_rid)),
        .write_data(dram_rdata)
    );
  end

  // The output register is loaded the cycle after its RAM read
  assign fill_read = (fill_count_q != 0) && !fill_loaded_q && (!fill_valid_q || fill_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q  <= '0;
      fill_head_q   <= '0;
      fill_tail_q   <= '0;
      fill_loaded_q <= 1'b0;
      fill_valid_q  <= 1'b0;
      fill_error_q  <= 1'b0;
      fill_stale_q  <= 1'b0;
    end else begin
      if (fill_read) begin
        fill_error_q <= miss_error_q[fill_queue_q[fill_head_q]];
        fill_stale_q <= miss_stale_q[fill_queue_q[fill_head_q]];
      end
      fill_count_q <= fill_count_q + (MISS_W + 1)'(fill_push) - (MISS_W + 1)'(fill_read);
      if (fill_push) begin
        fill_tail_q <= fill_tail_q + 1'b1;
      end
      if (fill_read) begin
        fill_head_q <= fill_head_q + 1'b1;
      end
      fill_loaded_q <= fill_read;
      if (fill_loaded_q) begin
        fill_valid_q <= 1'b1;
      end else if (fill_take) begin
        fill_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_push) begin
      fill_queue_q[fill_tail_q] <= MISS_W'(dram_rid);
    end
    if (fill_read) begin
      fill_miss_q  <= fill_queue_q[fill_head_q];
    end
    if (fill_loaded_q) begin
      fill_record <= {beat_data[1], beat_data[0]};
    end
  end

  assign fill_valid = fill_valid_q;
  // A stale record restarts its flow as a read error does. A record that was
  // also read with an error counts as a read error only.
  assign fill_error = fill_error_q || fill_stale_q;
  assign fill_stale = fill_stale_q && !fill_error_q;
  assign fill_miss  = fill_miss_q;
  assign fill_entry = miss_entry_q[fill_miss_q];

endmodule
