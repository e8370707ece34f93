// Flow index: two banks of rows of eight (fingerprint, record) entries and
// a stash, searched for every lookup. After reset every row is cleared before
// the first lookup. An op reads both rows when it enters I1 and patches in
// the index write of the previous cycle, which the RAM read missed. An op
// that shares a row with an install still in I2 waits for it, so two new
// flows never take one slot and a new flow is found by the packet behind it.
// The table sweep frees entries through a lock on one row: ops of that row
// wait in I1 while the row is read again and rewritten, and a stash entry of
// the row moves into the freed slot.
module mgd_flow_index
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              ready,
    // Ops in
    input  logic                              in_valid,
    output logic                              in_ready,
    input  flow_op_t                          in_op,
    // Ops with their index result, taken by the cache stage
    output logic                              out_valid,
    output flow_op_t                          out_op,
    output index_result_t                     out_result,
    output logic          [ RETURN_SLOTS-1:0] out_before,
    input  logic                              out_take,
    // Older lookups of the op in I1, registered with it into I2, and the
    // slots freed in the cycle before
    output logic          [       SLOT_W-1:0] i1_slot,
    input  logic          [ RETURN_SLOTS-1:0] i1_before,
    input  logic          [ RETURN_SLOTS-1:0] slot_freed,
    // Record of a new flow that the cache stage did not install
    input  logic                              give_back,
    input  logic          [FLOW_RECORD_W-1:0] give_back_record,
    // Set of the op that follows the head, for the cache's tag stage, and
    // the same set from I2's second slot alone
    output logic                              next_valid,
    output logic          [   FLOW_SET_W-1:0] next_set,
    output logic                              queued_valid,
    output logic          [   FLOW_SET_W-1:0] queued_set,
    input  logic          [              3:0] displace_slot,
    // Index write from the cache stage, in the cycle it takes an op
    input  index_write_t                      write,
    // Stash contents for the displacement and checker
    output logic          [   FLOW_STASH-1:0] stash_used,
    // Table sweep: entry probes and frees
    input  logic                              sweep_probe,
    input  logic                              sweep_free,
    input  logic                              sweep_right,
    input  logic          [   FLOW_ROW_W-1:0] sweep_row,
    input  logic          [              2:0] sweep_slot,
    input  logic                              sweep_busy,
    output logic                              sweep_probe_done,
    output index_entry_t                      sweep_entry,
    output logic                              sweep_free_done,
    output logic                              sweep_freed
);

  // Reset clear
  logic clear_active_q;
  logic [FLOW_ROW_W-1:0] clear_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b1;
      clear_row_q <= '0;
    end else if (clear_active_q) begin
      clear_row_q <= clear_row_q + 1'b1;
      if (clear_row_q == FLOW_ROW_W'(FLOW_ROWS - 1)) begin
        clear_active_q <= 1'b0;
      end
    end
  end

  assign ready = !clear_active_q;

  // Stage registers
  logic i0_valid_q;
  flow_op_t i0_op_q;
  logic i1_valid_q;
  logic i1_first_q;
  flow_op_t i1_op_q;
  // I2 holds two ops, so that I1 moves on registered state alone and the
  // cache stage's decision only selects which slot is kept
  logic [1:0] i2_valid_q;
  flow_op_t i2_op_q[2];
  index_result_t i2_result_q[2];
  logic [1:0][RETURN_SLOTS-1:0] i2_before_q;
  flow_op_t i1_out_op;
  index_result_t i1_out_result;

  logic i2_advance;
  logic i1_hold;
  logic i1_advance;
  logic i0_advance;

  assign i2_advance = !i2_valid_q[1];
  assign i1_advance = i1_valid_q && !i1_hold && i2_advance;
  assign i0_advance = i0_valid_q && (!i1_valid_q || i1_advance);
  assign in_ready   = ready && (!i0_valid_q || i0_advance);

  // Bank RAMs
  logic [1:0] bank_write_en;
  logic [FLOW_ROW_W-1:0] bank_write_row[2];
  index_row_t bank_write_data[2];
  index_row_t bank_read_data[2];
  logic bank_read_en;

  logic sweep_read;

  assign bank_read_en = i0_advance && i0_op_q.tracked;

  // Row writes: the cache stage's install or the sweep's commit, which is
  // only made in a cycle in which the cache stage can not write a row
  logic row_write_valid;
  logic row_write_right;
  logic [FLOW_ROW_W-1:0] row_write_row;
  index_row_t row_write_data;
  logic sweep_commit;
  index_row_t sweep_commit_data;

  always_comb begin
    row_write_valid = write.row_valid || sweep_commit;
    row_write_right = write.row_valid ? write.right : sweep_right;
    row_write_row   = write.row_valid ? write.row : sweep_row;
    row_write_data  = write.row_valid ? write.data : sweep_commit_data;
  end

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write_en[bank]   = clear_active_q || (row_write_valid && (row_write_right == 1'(bank)));
      bank_write_row[bank]  = clear_active_q ? clear_row_q : row_write_row;
      bank_write_data[bank] = clear_active_q ? '0 : row_write_data;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    mgd_ram_1r1w #(
        .DEPTH(FLOW_ROWS),
        .WIDTH(INDEX_ROW_W)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (bank_read_en || sweep_read),
        .read_addr (bank_read_en ? (bank == 0 ? i0_op_q.left_row : i0_op_q.right_row) : sweep_row),
        .read_data (bank_read_data[bank]),
        .write_en  (bank_write_en[bank]),
        .write_addr(bank_write_row[bank]),
        .write_data(bank_write_data[bank])
    );
  end

  // Index write of the read cycle, which the read does not see. Whether it
  // patches a bank is decided with the write, against the op that will be
  // in I1 in the next cycle, to keep the row compare out of I1's search.
  logic [1:0] patch_q;
  index_row_t last_write_data_q;
  logic [FLOW_ROW_W-1:0] next_i1_row[2];

  assign next_i1_row[0] = i0_advance ? i0_op_q.left_row : i1_op_q.left_row;
  assign next_i1_row[1] = i0_advance ? i0_op_q.right_row : i1_op_q.right_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        patch_q[bank] <= row_write_valid && row_write_right == 1'(bank) &&
            row_write_row == next_i1_row[bank];
      end
    end
  end

  always_ff @(posedge clk) begin
    last_write_data_q <= row_write_data;
  end

  // Stash
  logic [FLOW_STASH-1:0] stash_valid_q;
  // Searched by every lookup, so flops, declared packed
  stash_entry_t [FLOW_STASH-1:0] stash_q;

  // A stash write is registered here first, to keep the cache stage's
  // decision off the stash flops. I1 treats its slot as used and holds an op
  // of its rows until it lands.
  logic stash_write_q;
  logic [STASH_W-1:0] stash_write_slot_q;
  stash_entry_t stash_write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_write_q <= 1'b0;
    end else begin
      stash_write_q <= write.stash_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write.stash_valid) begin
      stash_write_slot_q <= write.stash_slot;
      stash_write_data_q <= write.stash;
    end
  end

  // A move out of the stash never meets a stash write of the same slot,
  // because a stash write lands in a free slot
  logic move_found_q;
  logic [STASH_W-1:0] move_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_valid_q <= '0;
    end else begin
      if (stash_write_q) begin
        stash_valid_q[stash_write_slot_q] <= stash_write_data_q.valid;
      end
      if (sweep_commit && move_found_q) begin
        stash_valid_q[move_slot_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stash_write_q) begin
      stash_q[stash_write_slot_q] <= stash_write_data_q;
    end
  end

  assign stash_used = stash_valid_q;

  // Rows as I1 sees them
  index_row_t i1_rows  [2];
  index_row_t i1_rows_q[2];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      i1_rows[bank] = patch_q[bank] ? last_write_data_q :
          (i1_first_q ? bank_read_data[bank] : i1_rows_q[bank]);
    end
  end

  always_ff @(posedge clk) begin
    if (i1_valid_q) begin
      i1_rows_q <= i1_rows;
    end
  end

  // A stash slot promised to the install in I2 is not free
  logic [FLOW_STASH-1:0] view_stash_used;

  logic [1:0] i2_installs;
  logic [1:0] i2_shares_row;

  always_comb begin
    view_stash_used = stash_valid_q;
    if (stash_write_q) begin
      view_stash_used[stash_write_slot_q] = 1'b1;
    end
    for (int slot = 0; slot < 2; slot++) begin
      i2_installs[slot] = i2_valid_q[slot] && i2_op_q[slot].tracked && !i2_result_q[slot].found;
      i2_shares_row[slot] = i2_op_q[slot].left_row == i1_op_q.left_row ||
          i2_op_q[slot].right_row == i1_op_q.right_row;
      if (i2_installs[slot] && i2_result_q[slot].place == PLACE_STASH) begin
        view_stash_used[i2_result_q[slot].stash_slot] = 1'b1;
      end
    end
  end


  // An op that shares a row with an install in I2 waits until that install
  // is written and has reached it through the patch, so the index write
  // never has a combinational path into I1
  logic lock_q;

  assign i1_hold = i1_valid_q && i1_op_q.tracked && (|(i2_installs & i2_shares_row) ||
      (stash_write_q && (stash_write_data_q.left_row == i1_op_q.left_row ||
      stash_write_data_q.right_row == i1_op_q.right_row)) ||
      (lock_q && (sweep_right ? i1_op_q.right_row : i1_op_q.left_row) == sweep_row));

  // Candidate search
  function automatic logic rejected(input logic [1:0] count,
                                    input logic [REJECTS-1:0][FLOW_RECORD_W-1:0] rejects,
                                    input logic [FLOW_RECORD_W-1:0] record);
    logic hit;
    hit = 1'b0;
    for (int index = 0; index < REJECTS; index++) begin
      if (2'(index) < count && rejects[index] == record) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // The candidates are matched in parallel and the first one is picked by a
  // binary tree, lower index first, because a chain of eighty compares does
  // not fit in the cycle
  localparam int unsigned CANDIDATES = 2 * FLOW_ROW_ENTRIES + FLOW_STASH;
  localparam int unsigned LEAVES = 1 << $clog2(CANDIDATES);

  logic found;
  logic [FLOW_RECORD_W-1:0] found_record;
  logic [CANDIDATES-1:0] candidate_match;
  logic [CANDIDATES-1:0][FLOW_RECORD_W-1:0] candidate_record;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int slot = 0; slot < FLOW_ROW_ENTRIES; slot++) begin
        candidate_record[bank*FLOW_ROW_ENTRIES+slot] = i1_rows[bank][slot].record;
        candidate_match[bank*FLOW_ROW_ENTRIES+slot] = i1_rows[bank][slot].valid &&
            i1_rows[bank][slot].fingerprint == i1_op_q.fingerprint &&
            !rejected(i1_op_q.reject_count, i1_op_q.rejects, i1_rows[bank][slot].record);
      end
    end
    for (int slot = 0; slot < FLOW_STASH; slot++) begin
      candidate_record[2*FLOW_ROW_ENTRIES+slot] = stash_q[slot].record;
      candidate_match[2*FLOW_ROW_ENTRIES+slot] = stash_valid_q[slot] &&
          stash_q[slot].fingerprint == i1_op_q.fingerprint &&
          stash_q[slot].left_row == i1_op_q.left_row &&
          stash_q[slot].right_row == i1_op_q.right_row &&
          !rejected(i1_op_q.reject_count, i1_op_q.rejects, stash_q[slot].record);
    end
  end

  // Pick tree, node n has children 2n and 2n+1. Beside it, a second tree
  // tells whether more than one candidate matches.
  logic [2*LEAVES-1:1] node_match;
  logic [2*LEAVES-1:1] node_more;
  logic [2*LEAVES-1:1][FLOW_RECORD_W-1:0] node_record;
  logic more;

  always_comb begin
    node_match  = '0;
    node_more   = '0;
    node_record = '0;
    for (int leaf = 0; leaf < CANDIDATES; leaf++) begin
      node_match[LEAVES+leaf]  = candidate_match[leaf];
      node_record[LEAVES+leaf] = candidate_record[leaf];
    end
    for (int node = LEAVES - 1; node >= 1; node--) begin
      node_match[node]  = node_match[2*node] || node_match[2*node+1];
      node_more[node]   = node_more[2*node] || node_more[2*node+1] ||
          (node_match[2*node] && node_match[2*node+1]);
      node_record[node] = node_match[2*node] ? node_record[2*node] : node_record[2*node+1];
    end
    found = node_match[1];
    more = node_more[1];
    found_record = node_record[1];
  end

  // Placement of a new flow: emptier row, left on a tie, then the stash
  logic pool_head_valid_q;
  logic [FLOW_RECORD_W-1:0] pool_head_q;
  logic pool_empty;
  logic [3:0] free_count[2];
  logic [2:0] free_slot[2];
  logic any_entry;
  logic place_right;
  logic stash_free;
  logic [STASH_W-1:0] stash_slot;
  place_e place;

  assign pool_empty = !pool_head_valid_q;

  always_comb begin
    any_entry = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      free_count[bank] = '0;
      free_slot[bank]  = '0;
      for (int slot = FLOW_ROW_ENTRIES - 1; slot >= 0; slot--) begin
        if (!i1_rows[bank][slot].valid) begin
          free_count[bank] = free_count[bank] + 1'b1;
          free_slot[bank]  = 3'(slot);
        end else begin
          any_entry = 1'b1;
        end
      end
    end
    stash_free = 1'b0;
    stash_slot = '0;
    for (int slot = FLOW_STASH - 1; slot >= 0; slot--) begin
      if (!view_stash_used[slot]) begin
        stash_free = 1'b1;
        stash_slot = STASH_W'(slot);
      end
    end
    place_right = free_count[1] > free_count[0];
    if (!pool_empty && free_count[place_right] != 0) begin
      place = PLACE_ROW;
    end else if (!pool_empty && stash_free) begin
      place = PLACE_STASH;
    end else if (any_entry) begin
      place = PLACE_DISPLACE;
    end else begin
      place = PLACE_NONE;
    end
  end

  // Free pool
  logic pool_take;
  logic list_push;
  logic list_room;
  index_entry_t probe_entry_q;

  assign pool_take = i1_advance && i1_op_q.tracked && !found &&
      (place == PLACE_ROW || place == PLACE_STASH);

  mgd_flow_pool u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .take            (pool_take),
      .head_valid_q    (pool_head_valid_q),
      .head_q          (pool_head_q),
      .give_back       (give_back),
      .give_back_record(give_back_record),
      .push            (list_push),
      .push_room       (list_room),
      .push_record     (probe_entry_q.record)
  );

  // Table sweep. A probe reads one row in a cycle that I0 leaves free. A free
  // locks the row, waits until no op of the row is in I2, reads the row
  // again and rewrites it with the entry cleared, or filled with a stash
  // entry of the row. Ops of the row wait in I1 while the lock is up, and
  // the write reaches them through the patch.
  typedef enum logic [1:0] {
    FREE_IDLE,
    FREE_WAIT,
    FREE_CHECK,
    FREE_COMMIT
  } free_state_e;

  free_state_e free_state_q;
  logic [$clog2(LOCK_WAIT_CYCLES+1)-1:0] lock_wait_q;
  logic probe_read_q;
  logic [1:0] i2_in_row;
  logic row_in_i2;
  index_row_t lock_data_q;
  logic free_abort;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      i2_in_row[slot] = i2_valid_q[slot] && i2_op_q[slot].tracked &&
          (sweep_right ? i2_op_q[slot].right_row : i2_op_q[slot].left_row) == sweep_row;
    end
  end

  assign row_in_i2 = |i2_in_row;
  assign sweep_read = ready && !bank_read_en && ((free_state_q == FREE_IDLE && sweep_probe &&
      !sweep_free && !probe_read_q) || (free_state_q == FREE_WAIT && !row_in_i2));
  assign sweep_probe_done = probe_read_q;
  assign sweep_entry = bank_read_data[sweep_right][sweep_slot];
  assign sweep_commit = free_state_q == FREE_COMMIT && !sweep_busy && list_room && !i2_installs[0];
  // A record already seen busy, or a full free list, ends the step before
  // the lock, so lookups are held only for records that look free
  assign free_abort = (free_state_q == FREE_IDLE && sweep_free && (sweep_busy || !list_room)) ||
      (free_state_q == FREE_WAIT && row_in_i2 && lock_wait_q == ($bits(
      lock_wait_q
  ))'(LOCK_WAIT_CYCLES)) ||
      (free_state_q == FREE_CHECK && bank_read_data[sweep_right][sweep_slot] != probe_entry_q) ||
      (free_state_q == FREE_COMMIT && (sweep_busy || !list_room));
  assign sweep_free_done = sweep_commit || free_abort;
  assign sweep_freed = sweep_commit;
  assign list_push = sweep_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_state_q <= FREE_IDLE;
      lock_q <= 1'b0;
      lock_wait_q <= '0;
      probe_read_q <= 1'b0;
    end else begin
      probe_read_q <= sweep_read && free_state_q == FREE_IDLE;
      case (free_state_q)
        FREE_IDLE: begin
          if (sweep_free && !free_abort) begin
            free_state_q <= FREE_WAIT;
            lock_q <= 1'b1;
            lock_wait_q <= '0;
          end
        end
        FREE_WAIT: begin
          if (free_abort) begin
            free_state_q <= FREE_IDLE;
            lock_q <= 1'b0;
          end else if (row_in_i2) begin
            lock_wait_q <= lock_wait_q + 1'b1;
          end else if (sweep_read) begin
            free_state_q <= FREE_CHECK;
          end
        end
        FREE_CHECK: begin
          if (free_abort) begin
            free_state_q <= FREE_IDLE;
            lock_q <= 1'b0;
          end else begin
            free_state_q <= FREE_COMMIT;
          end
        end
        default: begin
          if (sweep_free_done) begin
            free_state_q <= FREE_IDLE;
            lock_q <= 1'b0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (probe_read_q) begin
      probe_entry_q <= bank_read_data[sweep_right][sweep_slot];
    end
    if (free_state_q == FREE_CHECK) begin
      lock_data_q <= bank_read_data[sweep_right];
    end
  end

  // Stash entry of the locked row, searched from the flops while the row is
  // locked, so the commit takes a registered result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_found_q <= 1'b0;
      move_slot_q  <= '0;
    end else begin
      move_found_q <= 1'b0;
      move_slot_q  <= '0;
      for (int slot = FLOW_STASH - 1; slot >= 0; slot--) begin
        if (stash_valid_q[slot] &&
            (sweep_right ? stash_q[slot].right_row : stash_q[slot].left_row) == sweep_row) begin
          move_found_q <= 1'b1;
          move_slot_q  <= STASH_W'(slot);
        end
      end
    end
  end

  always_comb begin
    sweep_commit_data = lock_data_q;
    sweep_commit_data[sweep_slot] = '0;
    if (move_found_q) begin
      sweep_commit_data[sweep_slot] = '{
          valid: 1'b1,
          fingerprint: stash_q[move_slot_q].fingerprint,
          record: stash_q[move_slot_q].record
      };
    end
  end

  // Stage valid and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i0_valid_q <= 1'b0;
      i1_valid_q <= 1'b0;
      i1_first_q <= 1'b0;
      i2_valid_q <= '0;
    end else begin
      if (in_valid && in_ready) begin
        i0_valid_q <= 1'b1;
      end else if (i0_advance) begin
        i0_valid_q <= 1'b0;
      end
      if (i0_advance) begin
        i1_valid_q <= 1'b1;
        i1_first_q <= 1'b1;
      end else begin
        i1_first_q <= 1'b0;
        if (i1_advance) begin
          i1_valid_q <= 1'b0;
        end
      end
      // Slot 0 is the head; a take shifts slot 1 down
      if (out_take) begin
        i2_valid_q[0] <= i2_valid_q[1] || i1_advance;
        i2_valid_q[1] <= i2_valid_q[1] && i1_advance;
      end else if (i1_advance) begin
        i2_valid_q[0] <= 1'b1;
        i2_valid_q[1] <= i2_valid_q[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      i0_op_q <= in_op;
    end
    if (i0_advance) begin
      i1_op_q <= i0_op_q;
    end
  end

  always_comb begin
    i1_out_op = i1_op_q;
    i1_out_result.found = found;
    i1_out_result.more = more;
    i1_out_result.record = found ? found_record : pool_head_q;
    i1_out_result.place = place;
    i1_out_result.place_right = place_right;
    i1_out_result.place_slot = free_slot[place_right];
    i1_out_result.stash_slot = stash_slot;
    i1_out_result.left = i1_rows[0];
    i1_out_result.right = i1_rows[1];
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      if (i2_valid_q[1]) begin
        i2_op_q[0] <= i2_op_q[1];
        i2_result_q[0] <= i2_result_q[1];
      end else begin
        i2_op_q[0] <= i1_out_op;
        i2_result_q[0] <= i1_out_result;
      end
      i2_op_q[1] <= i1_out_op;
      i2_result_q[1] <= i1_out_result;
    end else if (i1_advance) begin
      if (i2_valid_q[0]) begin
        i2_op_q[1] <= i1_out_op;
        i2_result_q[1] <= i1_out_result;
      end else begin
        i2_op_q[0] <= i1_out_op;
        i2_result_q[0] <= i1_out_result;
      end
    end
  end

  // Older lookups of each I2 op, cleared as their slots free
  logic [RETURN_SLOTS-1:0] i1_before_view;

  assign i1_before_view = i1_before & ~slot_freed;
  assign i1_slot = i1_op_q.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i2_before_q <= '0;
    end else begin
      i2_before_q[0] <= i2_before_q[0] & ~slot_freed;
      i2_before_q[1] <= i2_before_q[1] & ~slot_freed;
      if (out_take) begin
        i2_before_q[0] <= (i2_valid_q[1] ? i2_before_q[1] : i1_before_view) & ~slot_freed;
        i2_before_q[1] <= i1_before_view;
      end else if (i1_advance) begin
        if (i2_valid_q[0]) begin
          i2_before_q[1] <= i1_before_view;
        end else begin
          i2_before_q[0] <= i1_before_view;
        end
      end
    end
  end

  // The set whose tag row the cache reads ahead for the op behind the head.
  // A displacement reads the set of the entry at the cache's rotating
  // position. The set of an op in I2's second slot is also given on its own,
  // from registers, for the tag stage's head register.
  logic queued_displace;
  logic i1_displace;
  index_row_t queued_row;
  index_row_t i1_row;
  logic [FLOW_SET_W-1:0] i1_set;

  assign queued_displace = !i2_result_q[1].found && i2_result_q[1].place == PLACE_DISPLACE;
  assign queued_row = displace_slot[3] ? i2_result_q[1].right : i2_result_q[1].left;
  assign queued_valid = i2_valid_q[1];
  assign queued_set = !i2_op_q[1].tracked ? '0 :
      queued_displace ? queued_row[displace_slot[2:0]].record[FLOW_SET_W-1:0] :
      i2_result_q[1].record[FLOW_SET_W-1:0];

  assign i1_displace = !i1_out_result.found && i1_out_result.place == PLACE_DISPLACE;
  assign i1_row = displace_slot[3] ? i1_out_result.right : i1_out_result.left;
  assign i1_set = i1_displace ? i1_row[displace_slot[2:0]].record[FLOW_SET_W-1:0] :
      i1_out_result.record[FLOW_SET_W-1:0];
  assign next_valid = i2_valid_q[1] ? i2_op_q[1].tracked : i1_valid_q && i1_op_q.tracked;
  assign next_set = i2_valid_q[1] ? queued_set : i1_set;

  assign out_valid = i2_valid_q[0];
  assign out_op = i2_op_q[0];
  assign out_result = i2_result_q[0];
  assign out_before = i2_before_q[0];

endmodule
