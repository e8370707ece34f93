// Packet buffer unit testbench
//
// Frames of known contents go in back to back. A link walker learns each
// packet's cell chain through the egress link lookup; engine and egress models
// then read the cells with random contention and urgency and check data and
// next pointers, and every packet is freed through the egress or drop port.
// Expectations come from the frame contents and the allocation rules alone.
module tb_buffer;
  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned READ_LATENCY_EDGES = BUFFER_READ_LATENCY;
  localparam int unsigned ADMIT_BANKS = 3;
  localparam int unsigned SPREAD_CELLS = MAX_PKT_CELLS + 3;

  `include "mgd_tb_harness.svh"

  // DUT ports
  logic ingress_tvalid;
  logic ingress_tready;
  logic [DATA_W-1:0] ingress_tdata;
  logic [BEAT_BYTES-1:0] ingress_tkeep;
  logic ingress_tlast;
  ingress_user_t ingress_tuser;
  logic admit_enable;
  logic ingress_beat_valid;
  pkt_id_t ingress_id;
  logic [CELL_W:0] cells_used;
  logic [SLICES-1:0] read_valid;
  logic [SLICES-1:0] read_urgent;
  logic [CELL_W-1:0] read_cell[SLICES];
  logic [SLICES-1:0] read_ready;
  logic [SLICES-1:0] read_data_valid;
  logic [DATA_W-1:0] read_data[SLICES];
  logic [CELL_W-1:0] read_data_next[SLICES];
  logic egress_read_valid;
  logic [CELL_W-1:0] egress_read_cell;
  logic egress_read_ready;
  logic egress_data_valid;
  logic [DATA_W-1:0] egress_data;
  logic [CELL_W-1:0] egress_data_next;
  logic egress_link_valid;
  logic [CELL_W-1:0] egress_link_cell;
  logic [CELL_W-1:0] egress_link_next;
  logic egress_free_valid;
  logic egress_free_ready;
  logic [CELL_W-1:0] egress_free_head;
  logic drop_free_valid;
  logic drop_free_ready;
  logic [CELL_W-1:0] drop_free_head;

  mgd_packet_buffer dut (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_tvalid(ingress_tvalid),
      .ingress_tready(ingress_tready),
      .ingress_tdata(ingress_tdata),
      .ingress_tkeep(ingress_tkeep),
      .ingress_tlast(ingress_tlast),
      .ingress_tuser(ingress_tuser),
      .admit_enable(admit_enable),
      .ingress_beat_valid(ingress_beat_valid),
      .ingress_id(ingress_id),
      .cells_used(cells_used),
      .read_valid(read_valid),
      .read_urgent(read_urgent),
      .read_cell(read_cell),
      .read_ready(read_ready),
      .read_data_valid(read_data_valid),
      .read_data(read_data),
      .read_data_next(read_data_next),
      .egress_read_valid(egress_read_valid),
      .egress_read_cell(egress_read_cell),
      .egress_read_ready(egress_read_ready),
      .egress_data_valid(egress_data_valid),
      .egress_data(egress_data),
      .egress_data_next(egress_data_next),
      .egress_link_valid(egress_link_valid),
      .egress_link_cell(egress_link_cell),
      .egress_link_next(egress_link_next),
      .egress_free_valid(egress_free_valid),
      .egress_free_ready(egress_free_ready),
      .egress_free_head(egress_free_head),
      .drop_free_valid(drop_free_valid),
      .drop_free_ready(drop_free_ready),
      .drop_free_head(drop_free_head)
  );

  // Test settings
  int unsigned packets;
  int unsigned len_min;
  int unsigned len_max;
  int unsigned gap_pct;
  int unsigned scan_pct;
  int unsigned egress_pct;
  int unsigned engine_pct;
  int unsigned urgent_pct;
  bit fill_test;
  int unsigned scan_copies;
  int unsigned offered_limit;
  int unsigned contended_frames;
  int unsigned recycle_cycles;

  // Bank phases: which packets may be freed, and which are read under contention
  typedef enum int unsigned {
    FREE_ALL,
    FREE_NONE,
    FREE_LOW_BANKS,
    FREE_BANK_ZERO,
    FREE_OTHER_BANKS
  } free_policy_e;

  bit bank_test;
  int unsigned low_banks;
  free_policy_e free_policy;
  bit contend_phase;
  int unsigned parked[$];

  // Packet records, indexed by arrival number
  pkt_id_t packet_id[];
  int unsigned packet_len[];
  bit packet_scan[];
  bit packet_egress[];
  int unsigned packet_cells[][$];
  int unsigned packet_reads_left[];
  bit packet_len_chosen[];
  bit packet_contend[];
  bit packet_free_forced[];

  int unsigned walk_queue[$];
  int unsigned scan_queue[$];
  int unsigned egress_queue[$];
  int unsigned free_queue[$];
  bit cell_live[CELLS];
  int unsigned cell_allocations[CELLS];

  // Statistics
  int unsigned freed;
  int unsigned max_urgent_wait;
  int unsigned egress_busy_cycles;
  int unsigned egress_grant_cycles;
  int unsigned start_stall_cycles;
  bit hold_frees;
  bit reset_offer;

  // Admission state from the free lists
  // These tests steer by the free counts of the banks, which only the
  // free lists hold. The counts choose the phase and tell a rightful hold
  // of a frame start from a wrong one, and are never expected values.
  function automatic int unsigned bank_free(int unsigned bank);
    return 32'(dut.list_free_count[bank]);
  endfunction

  function automatic int unsigned banks_with_free();
    int unsigned count;
    count = 0;
    for (int unsigned bank = 0; bank < BANKS; bank++) if (bank_free(bank) != 0) count++;
    return count;
  endfunction

  function automatic int unsigned free_outside_fullest();
    int unsigned total;
    int unsigned first;
    int unsigned second;
    total  = 0;
    first  = 0;
    second = 0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      total += bank_free(bank);
      if (bank_free(bank) > first) begin
        second = first;
        first  = bank_free(bank);
      end else if (bank_free(bank) > second) begin
        second = bank_free(bank);
      end
    end
    return total - first - second;
  endfunction

  // A frame start may wait only while the buffer lacks room for a
  // maximum-size frame outside its two fullest banks
  function automatic bit start_allowed();
    return (free_outside_fullest() >= SPREAD_CELLS) && (banks_with_free() >= ADMIT_BANKS)
        && (cells_used <= (CELL_W + 1)'(CELLS - MAX_PKT_CELLS));
  endfunction

  // Compare a returned cell with the frame, valid bytes only
  task automatic check_cell(string who, int unsigned number, int unsigned index,
                            logic [DATA_W-1:0] data, logic [CELL_W-1:0] next);
    int unsigned valid_bytes;
    logic [DATA_W-1:0] expected;
    expected = beat_data(number, index);
    valid_bytes = packet_len[number] - index * BEAT_BYTES;
    if (valid_bytes > BEAT_BYTES) valid_bytes = BEAT_BYTES;
    for (int unsigned b = 0; b < valid_bytes; b++) begin
      if (data[8*b+:8] !== expected[8*b+:8]) begin
        $fatal(1, "%s: packet %0d cell %0d byte %0d is %02x, expected %02x", who, number, index, b,
               data[8*b+:8], expected[8*b+:8]);
      end
    end
    if (index + 1 < packet_cells[number].size()
        && next !== CELL_W'(packet_cells[number][index+1])) begin
      $fatal(1, "%s: packet %0d cell %0d next pointer %0d, chain says %0d", who, number, index,
             next, packet_cells[number][index+1]);
    end
  endtask

  task automatic reads_done(int unsigned number);
    packet_reads_left[number]--;
    if (packet_reads_left[number] == 0) free_queue.push_back(number);
  endtask

  // Ingress driver
  int unsigned in_number;
  int unsigned in_beat;
  int unsigned in_waiting;

  // The bank tests draw a frame's length when it is first offered, so the
  // phase in force then decides it.
  task automatic drive_beat();
    int unsigned beats;
    if (!packet_len_chosen[in_number]) begin
      packet_len[in_number] = $urandom_range(len_max, len_min);
      packet_contend[in_number] = contend_phase;
      packet_len_chosen[in_number] = 1'b1;
    end
    beats = frame_beats(packet_len[in_number]);
    ingress_tvalid <= 1'b1;
    ingress_tdata  <= beat_data(in_number, in_beat);
    ingress_tlast  <= (in_beat == beats - 1);
    ingress_tkeep  <= beat_keep(packet_len[in_number], in_beat);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (ingress_tready) $fatal(1, "tready in reset");
      drive_beat();
    end else begin
      if (ingress_tvalid && ingress_tready) begin
        if (!ingress_beat_valid) $fatal(1, "accepted beat without ingress_beat_valid");
        if (in_beat == 0) begin
          packet_id[in_number] = ingress_id;
        end else if (ingress_id !== packet_id[in_number]) begin
          $fatal(1, "packet %0d: ingress_id changed within the frame", in_number);
        end
        if (ingress_tlast) begin
          walk_queue.push_back(in_number);
          in_number++;
          in_beat = 0;
        end else begin
          in_beat++;
        end
      end else if (ingress_tvalid && in_beat == 0) begin
        start_stall_cycles++;
        in_waiting++;
      end else if (ingress_beat_valid) begin
        $fatal(1, "ingress_beat_valid without a handshake");
      end
      if (ingress_tvalid && !ingress_tready && in_beat != 0) begin
        $fatal(1, "tready low in the middle of a frame");
      end

      // Admission check in the fill test
      if (hold_frees && in_waiting > 100) begin
        if (start_allowed()) begin
          $fatal(1, "frame held at %0d cells used, %0d free cells outside the two fullest banks",
                 cells_used, free_outside_fullest());
        end
        $display("fill: frame start held with %0d cells used, %0d outside the two fullest banks",
                 cells_used, free_outside_fullest());
        hold_frees = 1'b0;
      end

      if (in_number < offered_limit && (!ingress_tvalid || ingress_tready)) begin
        if (in_beat == 0) in_waiting = 0;
        if ($urandom_range(99) >= gap_pct) begin
          drive_beat();
        end else begin
          ingress_tvalid <= 1'b0;
        end
      end else if (in_number >= offered_limit) begin
        ingress_tvalid <= 1'b0;
      end
    end
  end

  // Link walker
  bit walk_busy;
  bit walk_pending;
  int unsigned walk_number;
  int unsigned walk_left;

  task automatic walk_record(int unsigned cell_index);
    int unsigned number;
    number = walk_number;
    if (cell_live[cell_index])
      $fatal(1, "packet %0d: cell %0d already holds a live packet", number, cell_index);
    if (packet_cells[number].size() == 0
        && packet_id[number].gen !== PKT_GEN_W'(cell_allocations[cell_index])) begin
      $fatal(1, "packet %0d: head %0d generation %0d, expected %0d", number, cell_index,
             packet_id[number].gen, PKT_GEN_W'(cell_allocations[cell_index]));
    end
    cell_live[cell_index] = 1'b1;
    cell_allocations[cell_index]++;
    packet_cells[number].push_back(cell_index);
  endtask

  task automatic walk_finish();
    int unsigned number;
    number = walk_number;
    if (bank_test) begin
      packet_scan[number]   = packet_contend[number];
      packet_egress[number] = packet_contend[number];
    end else begin
      packet_scan[number]   = ($urandom_range(99) < scan_pct);
      packet_egress[number] = ($urandom_range(99) < egress_pct);
    end
    packet_reads_left[number] = 1 + scan_copies * int'(packet_scan[number])
        + int'(packet_egress[number]);
    if (packet_scan[number]) begin
      repeat (scan_copies) scan_queue.push_back(number);
    end
    if (packet_egress[number]) egress_queue.push_back(number);
    reads_done(number);
    walk_busy = 1'b0;
  endtask

  bit walk_read_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      egress_link_valid <= reset_offer;
    end else begin
      if (walk_pending) begin
        walk_record(32'(egress_link_next));
        walk_left--;
        walk_pending = 1'b0;
        if (walk_left == 0) walk_finish();
      end
      walk_pending = walk_read_q;
      egress_link_valid <= 1'b0;
      walk_read_q = 1'b0;
      if (!walk_busy && walk_queue.size() != 0 && !walk_pending) begin
        walk_number = walk_queue.pop_front();
        walk_busy   = 1'b1;
        walk_left   = frame_beats(packet_len[walk_number]);
        if (walk_left > MAX_PKT_CELLS) walk_left = MAX_PKT_CELLS;
        walk_record(32'(packet_id[walk_number].head));
        walk_left--;
        if (walk_left == 0) walk_finish();
      end
      if (walk_busy && !walk_pending) begin
        egress_link_valid <= 1'b1;
        egress_link_cell  <= CELL_W'(packet_cells[walk_number][$]);
        walk_read_q = 1'b1;
      end
    end
  end

  // Engine and egress read models: reader SLICES is egress
  localparam int unsigned READERS = SLICES + 1;
  bit reader_busy[READERS];
  int unsigned reader_number[READERS];
  int unsigned reader_next_index[READERS];
  int unsigned reader_returned[READERS];
  bit reader_requesting[READERS];
  bit reader_urgent_now[READERS];
  int unsigned reader_wait[READERS];
  int unsigned reader_expect[READERS][$];
  int unsigned reader_due[READERS][$];

  function automatic bit reader_granted(int unsigned r);
    return (r == SLICES) ? egress_read_ready : read_ready[r];
  endfunction

  function automatic bit reader_data_valid(int unsigned r);
    return (r == SLICES) ? egress_data_valid : read_data_valid[r];
  endfunction

  task automatic reader_drive(int unsigned r, bit valid, bit urgent, int unsigned cell_index);
    if (r == SLICES) begin
      egress_read_valid <= valid;
      egress_read_cell  <= CELL_W'(cell_index);
    end else begin
      read_valid[r]  <= valid;
      read_urgent[r] <= urgent;
      read_cell[r]   <= CELL_W'(cell_index);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (read_ready != '0 || egress_read_ready) $fatal(1, "read granted in reset");
      for (int unsigned r = 0; r < READERS; r++) reader_drive(r, reset_offer, reset_offer, r);
    end else begin
      for (int unsigned r = 0; r < READERS; r++) begin
        string who;
        who = (r == SLICES) ? "egress" : $sformatf("engine %0d", r);

        // Data return, in grant order at a fixed latency
        if (reader_data_valid(r)) begin
          int unsigned number;
          int unsigned index;
          if (reader_expect[r].size() == 0) $fatal(1, "%s: data without a read", who);
          if (reader_due[r][0] != cycle) begin
            $fatal(1, "%s: data at cycle %0d, due at %0d", who, cycle, reader_due[r][0]);
          end
          void'(reader_due[r].pop_front());
          index  = reader_expect[r].pop_front();
          number = reader_number[r];
          if (r == SLICES) begin
            check_cell(who, number, index, egress_data, egress_data_next);
          end else begin
            check_cell(who, number, index, read_data[r], read_data_next[r]);
          end
          reader_returned[r]++;
          if (reader_returned[r] == packet_cells[number].size()) begin
            reader_busy[r] = 1'b0;
            reads_done(number);
          end
        end else if (reader_due[r].size() != 0 && reader_due[r][0] <= cycle) begin
          $fatal(1, "%s: data due at cycle %0d missing", who, reader_due[r][0]);
        end

        // Grant of the request driven last cycle
        if (reader_requesting[r]) begin
          if (reader_granted(r)) begin
            reader_expect[r].push_back(reader_next_index[r]);
            reader_due[r].push_back(cycle + READ_LATENCY_EDGES);
            reader_next_index[r]++;
            reader_requesting[r] = 1'b0;
            if (reader_urgent_now[r] && reader_wait[r] > max_urgent_wait) begin
              max_urgent_wait = reader_wait[r];
            end
            reader_wait[r] = 0;
            if (r == SLICES) egress_grant_cycles++;
          end else begin
            reader_wait[r]++;
            if (r == SLICES) egress_busy_cycles++;
          end
        end else if (reader_granted(r)) begin
          $fatal(1, "%s: grant without a request", who);
        end

        // Next packet
        if (!reader_busy[r] && reader_expect[r].size() == 0) begin
          if (r == SLICES && egress_queue.size() != 0) begin
            reader_number[r] = egress_queue.pop_front();
            reader_busy[r]   = 1'b1;
          end else if (r != SLICES && scan_queue.size() != 0) begin
            reader_number[r] = scan_queue.pop_front();
            reader_busy[r]   = 1'b1;
          end
          if (reader_busy[r]) begin
            reader_next_index[r] = 0;
            reader_returned[r]   = 0;
          end
        end

        // Next request: egress asks every cycle, engines at random
        if (!reader_requesting[r] && reader_busy[r]
            && reader_next_index[r] < packet_cells[reader_number[r]].size()
            && (r == SLICES || $urandom_range(
                99
            ) < engine_pct)) begin
          reader_requesting[r] = 1'b1;
          reader_urgent_now[r] = (r != SLICES) && ($urandom_range(99) < urgent_pct);
          reader_wait[r] = 0;
        end
        reader_drive(
            r, reader_requesting[r], reader_urgent_now[r],
            reader_requesting[r] ? packet_cells[reader_number[r]][reader_next_index[r]] : 0);
      end
    end
  end

  // Frees
  bit free_egress_pending;
  bit free_drop_pending;
  int unsigned free_egress_number;
  int unsigned free_drop_number;

  task automatic release_cells(int unsigned number);
    foreach (packet_cells[number][k]) cell_live[packet_cells[number][k]] = 1'b0;
    freed++;
  endtask

  function automatic bit free_allowed(int unsigned number);
    if (packet_free_forced[number]) return 1'b1;
    foreach (packet_cells[number][k]) begin
      int unsigned bank;
      bank = packet_cells[number][k] / BANK_CELLS;
      case (free_policy)
        FREE_NONE: return 1'b0;
        FREE_LOW_BANKS: if (bank >= low_banks) return 1'b0;
        FREE_BANK_ZERO: if (bank != 0) return 1'b0;
        FREE_OTHER_BANKS: if (bank == 0) return 1'b0;
        default: ;
      endcase
    end
    return 1'b1;
  endfunction

  task automatic set_free_policy(free_policy_e policy);
    free_policy = policy;
    while (parked.size() != 0) free_queue.push_back(parked.pop_front());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (egress_free_ready || drop_free_ready) $fatal(1, "free taken in reset");
      egress_free_valid <= reset_offer;
      drop_free_valid   <= reset_offer;
    end else begin
      if (free_egress_pending && egress_free_ready) begin
        release_cells(free_egress_number);
        free_egress_pending = 1'b0;
      end
      if (free_drop_pending && drop_free_ready) begin
        release_cells(free_drop_number);
        free_drop_pending = 1'b0;
      end
      if (!hold_frees) begin
        for (int unsigned tries = 0; tries < 2; tries++) begin
          while (free_queue.size() != 0 && !free_allowed(
              free_queue[0]
          )) begin
            parked.push_back(free_queue.pop_front());
          end
          if (free_queue.size() == 0) break;
          if (packet_egress[free_queue[0]] && !free_egress_pending) begin
            free_egress_number  = free_queue.pop_front();
            free_egress_pending = 1'b1;
          end else if (!packet_egress[free_queue[0]] && !free_drop_pending) begin
            free_drop_number  = free_queue.pop_front();
            free_drop_pending = 1'b1;
          end
        end
      end
      egress_free_valid <= free_egress_pending;
      egress_free_head  <= packet_id[free_egress_number].head;
      drop_free_valid   <= free_drop_pending;
      drop_free_head    <= packet_id[free_drop_number].head;
    end
  end

  // Bank phases
  task automatic wait_until_held();
    while (in_waiting <= 100) @(posedge clk);
    if (start_allowed()) begin
      $fatal(1, "frame held at %0d cells used, %0d free cells outside the two fullest banks",
             cells_used, free_outside_fullest());
    end
  endtask

  task automatic wait_banks_empty(int unsigned first, int unsigned last);
    bit empty;
    do begin
      @(posedge clk);
      if (in_number + 10 >= packets) begin
        $fatal(1, "out of packet records before banks %0d to %0d emptied", first, last);
      end
      empty = 1'b1;
      for (int unsigned bank = first; bank <= last; bank++) if (bank_free(bank) != 0) empty = 1'b0;
    end while (!empty);
  endtask

  // A held start must go in within 20 cycles of the admission rule letting it
  task automatic check_rightful_hold(inout int unsigned allowed_cycles);
    if (in_waiting > 100 && start_allowed()) allowed_cycles++;
    else allowed_cycles = 0;
    if (allowed_cycles > 20) begin
      $fatal(1, "frame held at %0d cells used with %0d free cells outside the two fullest banks",
             cells_used, free_outside_fullest());
    end
  endtask

  // Frame starts wait while the banks other than the two fullest have too
  // few free cells, even with room for a maximum-size frame in the buffer.
  // The test waits for such a hold, then checks that no frame goes in for
  // hold_cycles.
  task automatic check_bank_hold(int unsigned hold_cycles);
    int unsigned first;
    int unsigned allowed_cycles;
    allowed_cycles = 0;
    while (in_waiting <= 100 || cells_used > (CELL_W + 1)'(CELLS - MAX_PKT_CELLS)
           || free_outside_fullest() >= SPREAD_CELLS) begin
      @(posedge clk);
      if (in_number + 10 >= packets) $fatal(1, "out of packet records before the bank hold");
      check_rightful_hold(allowed_cycles);
    end
    $display("bank hold: frame start held from cycle %0d, %0d cells used, free cells in %0d banks",
             cycle - in_waiting, cells_used, banks_with_free());
    first = in_number;
    repeat (hold_cycles) begin
      @(posedge clk);
      if (in_number != first) begin
        $fatal(1, "frame admitted with %0d free cells outside the two fullest banks",
               free_outside_fullest());
      end
    end
  endtask

  // Only banks below low_banks keep free cells while ten urgent engines and
  // egress read every jumbo frame and ingress writes at full rate. With two
  // such banks the other six keep the few free cells they had when the
  // buffer filled, too few for a frame, so frame starts are held at once.
  // The contended phase then runs with the third bank freed as well, once
  // the frames have used up the cells of the other banks.
  task automatic low_bank_phases();
    int unsigned first;
    free_policy = FREE_NONE;
    wait_until_held();
    $display("bank test: buffer full at cycle %0d, %0d cells used", cycle, cells_used);
    set_free_policy(FREE_LOW_BANKS);
    if (low_banks < ADMIT_BANKS) begin
      check_bank_hold(recycle_cycles);
      low_banks = ADMIT_BANKS;
      set_free_policy(FREE_LOW_BANKS);
      $display("bank test: banks below %0d free again from cycle %0d", low_banks, cycle);
    end
    wait_banks_empty(low_banks, BANKS - 1);
    $display("bank test: only banks below %0d have free cells from cycle %0d", low_banks, cycle);
    len_min = MAX_PKT_BYTES;
    len_max = MAX_PKT_BYTES;
    contend_phase = 1'b1;
    first = in_number;
    while (in_number < first + contended_frames) begin
      @(posedge clk);
      for (int unsigned bank = low_banks; bank < BANKS; bank++) begin
        if (bank_free(bank) != 0) $fatal(1, "bank %0d got free cells in the contended phase", bank);
      end
    end
    offered_limit = in_number + 1;
    set_free_policy(FREE_ALL);
  endtask

  // Frees one parked single-cell packet of bank 2
  task automatic return_thin_cell();
    foreach (parked[k]) begin
      if (!packet_free_forced[parked[k]] && packet_cells[parked[k]].size() == 1
          && packet_cells[parked[k]][0] / BANK_CELLS == 2) begin
        packet_free_forced[parked[k]] = 1'b1;
        free_queue.push_back(parked[k]);
        parked.delete(k);
        return;
      end
    end
    $fatal(1, "thin bank: no parked cell of bank 2 left at cycle %0d", cycle);
  endtask

  task automatic check_thin_banks();
    for (int unsigned bank = 3; bank < BANKS; bank++) begin
      if (bank_free(bank) != 0) $fatal(1, "bank %0d got free cells in the thin phase", bank);
    end
  endtask

  // Banks 0 to 2 are freed until the frames have used up the others, then
  // bank 2 is freed no more. Frames drain it until their starts are held
  // with free cells still in three banks, where a jumbo frame would write
  // nearly all its cells alternately into banks 0 and 1. Then bank 2 gets a
  // cell back every THIN_RETURN_CYCLES, each jumbo frame starts once bank 2
  // holds enough cells and drains it again, and ten urgent engines read
  // every one of them.
  localparam int unsigned THIN_RETURN_CYCLES = 6;
  localparam int unsigned THIN_FRAMES = 8;

  task automatic thin_bank_phases();
    int unsigned first;
    int unsigned allowed_cycles;
    int unsigned fewest_at_start;
    int unsigned thin_free;
    free_policy = FREE_NONE;
    wait_until_held();
    low_banks = ADMIT_BANKS;
    set_free_policy(FREE_LOW_BANKS);
    wait_banks_empty(ADMIT_BANKS, BANKS - 1);
    low_banks = 2;
    set_free_policy(FREE_LOW_BANKS);
    $display("thin bank: only banks 0 to 2 have free cells, bank 2 freed no more from cycle %0d",
             cycle);
    check_bank_hold(recycle_cycles);
    check_thin_banks();
    if (bank_free(2) == 0) $fatal(1, "thin bank: bank 2 ran dry");
    $display("thin bank: no frame start in %0d cycles with %0d free cells in bank 2",
             recycle_cycles, bank_free(2));
    len_min = MAX_PKT_BYTES;
    len_max = MAX_PKT_BYTES;
    contend_phase = 1'b1;
    first = in_number;

    allowed_cycles = 0;
    fewest_at_start = BANK_CELLS;
    while (in_number < first + THIN_FRAMES) begin
      @(posedge clk);
      if (cycle % THIN_RETURN_CYCLES == 0) return_thin_cell();
      thin_free = bank_free(2);
      if (ingress_tvalid && ingress_tready && !dut.u_writer.in_frame_q
          && thin_free < fewest_at_start) begin
        fewest_at_start = thin_free;
      end
      check_rightful_hold(allowed_cycles);
      check_thin_banks();
    end
    // The frames must have started near the rule's limit, or the phase
    // tested nothing that the three-bank test does not
    if (fewest_at_start > SPREAD_CELLS + 20) begin
      $fatal(1, "thin bank: every frame started with at least %0d free cells in bank 2",
             fewest_at_start);
    end
    $display("thin bank: %0d frames, the fewest free cells of bank 2 at a frame start %0d",
             in_number - first, fewest_at_start);
    offered_limit = in_number + 1;
    set_free_policy(FREE_ALL);
  endtask

  // Only bank 0 keeps free cells, so the frame starts are held once the
  // other banks run dry. Then the other banks get their cells back through
  // their fetch pipelines while bank 0 drains.
  task automatic one_bank_phases();
    free_policy = FREE_NONE;
    wait_until_held();
    set_free_policy(FREE_BANK_ZERO);
    check_bank_hold(recycle_cycles);
    set_free_policy(FREE_OTHER_BANKS);
    wait_banks_empty(0, 0);
    $display("one bank: bank 0 empty at cycle %0d", cycle);
    repeat (100) @(posedge clk);
    offered_limit = in_number + 1;
    set_free_policy(FREE_ALL);
  endtask

  // Every cell goes through its bank's free queue at least once, then bank 0
  // is drained until its queue is empty while the other banks are served, and
  // then it refills.
  task automatic recycle_phases();
    while (in_number < CELLS + CELLS / 8) @(posedge clk);
    $display("recycle: %0d frames in at cycle %0d", in_number, cycle);
    set_free_policy(FREE_OTHER_BANKS);
    wait_banks_empty(0, 0);
    $display("recycle: bank 0 empty at cycle %0d", cycle);
    repeat (100) @(posedge clk);
    set_free_policy(FREE_ALL);
    repeat (recycle_cycles) @(posedge clk);
    offered_limit = in_number + 1;
  endtask

  // Main sequence
  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    packets = 600;
    len_min = MIN_PKT_BYTES;
    len_max = MAX_PKT_BYTES;
    gap_pct = 10;
    scan_pct = 70;
    egress_pct = 70;
    engine_pct = 50;
    urgent_pct = 20;
    fill_test = 1'b0;
    scan_copies = 1;
    bank_test = 1'b0;
    low_banks = BANKS;
    contend_phase = 1'b0;
    free_policy = FREE_ALL;
    contended_frames = 24;
    recycle_cycles = 3_000;
    case (mode)
      "random": ;
      "small": begin
        packets = 6000;
        len_max = 200;
        gap_pct = 0;
      end
      "jumbo": begin
        packets = 200;
        len_min = MAX_PKT_BYTES;
        gap_pct = 0;
        scan_pct = 60;
        egress_pct = 100;
        engine_pct = 100;
        urgent_pct = 50;
      end
      "contend": begin
        packets = 120;
        len_min = MAX_PKT_BYTES;
        gap_pct = 0;
        scan_pct = 100;
        scan_copies = SLICES;
        egress_pct = 100;
        engine_pct = 100;
        urgent_pct = 100;
      end
      "fill": begin
        packets   = 400;
        gap_pct   = 0;
        fill_test = 1'b1;
      end
      "two_banks", "three_banks", "one_bank", "recycle", "thin_bank": begin
        packets = 24_000;
        len_min = BEAT_BYTES;
        len_max = BEAT_BYTES;
        gap_pct = 0;
        scan_copies = SLICES;
        engine_pct = 100;
        urgent_pct = 100;
        bank_test = 1'b1;
        low_banks = (mode == "two_banks" || mode == "thin_bank") ? 2 : 3;
      end
      default:  $fatal(1, "unknown mode %s", mode);
    endcase
    void'($value$plusargs("packets=%d", packets));
    $display("tb_buffer: mode %s, %0d packets", mode, packets);

    packet_id = new[packets];
    packet_len = new[packets];
    packet_scan = new[packets];
    packet_egress = new[packets];
    packet_cells = new[packets];
    packet_reads_left = new[packets];
    packet_len_chosen = new[packets];
    packet_contend = new[packets];
    packet_free_forced = new[packets];
    if (!bank_test) begin
      foreach (packet_len[n]) packet_len[n] = $urandom_range(len_max, len_min);
      foreach (packet_len_chosen[n]) packet_len_chosen[n] = 1'b1;
    end
    offered_limit = packets;
    hold_frees = fill_test;

    ingress_tvalid = 1'b0;
    ingress_tdata = '0;
    ingress_tkeep = '0;
    ingress_tlast = 1'b0;
    ingress_tuser = '0;
    read_valid = '0;
    read_urgent = '0;
    foreach (read_cell[r]) read_cell[r] = '0;
    egress_read_valid = 1'b0;
    egress_read_cell = '0;
    egress_link_valid = 1'b0;
    egress_link_cell = '0;
    egress_free_valid = 1'b0;
    egress_free_head = '0;
    drop_free_valid = 1'b0;
    drop_free_head = '0;

    // Every port is offered a transfer in reset and none may be taken. The
    // first frame is held from reset on, so it goes in as soon as tready rises.
    admit_enable = 1'b1;
    reset_offer = 1'b1;
    repeat (5) @(posedge clk);
    reset_offer = 1'b0;
    harness_release_reset(1);

    if (mode == "recycle") recycle_phases();
    else if (mode == "one_bank") one_bank_phases();
    else if (mode == "thin_bank") thin_bank_phases();
    else if (bank_test) low_bank_phases();

    while (freed < offered_limit) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d of %0d packets freed", freed, offered_limit);
      end
    end
    // The walker may still hold four queued frees and walk a fifth
    repeat (400 + 5 * MAX_PKT_CELLS) @(posedge clk);

    // Every cell_index back, the held cell_index aside
    foreach (cell_live[c]) if (cell_live[c]) $fatal(1, "cell_index %0d still live", c);
    if (cells_used != 1) $fatal(1, "cells_used %0d after every free, expected 1", cells_used);
    if (fill_test && hold_frees) $fatal(1, "fill test never filled the buffer");
    $display("tb_buffer: %0d cycles, largest urgent wait %0d, egress granted %0d of %0d requests",
             cycle, max_urgent_wait, egress_grant_cycles, egress_grant_cycles + egress_busy_cycles);
    $display("tb_buffer: %0d cycles with a frame start held", start_stall_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
