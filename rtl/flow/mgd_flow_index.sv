// Flow index: two banks of rows of eight (fingerprint, record) entries and
// a stash, searched for every lookup. After reset every row is cleared before
// the first lookup. An op reads both rows when it enters I1 and patches in
// the index write of the previous cycle, which the RAM read missed. An op
// that shares a row with an install still in I2 waits for it, so two new
// flows never take one slot and a new flow is found by the packet behind it.
module mgd_flow_index
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    output logic                           ready,
    // Ops in
    input  logic                           in_valid,
    output logic                           in_ready,
    input  flow_op_t                       in_op,
    // Ops with their index result, taken by the cache stage
    output logic                           out_valid,
    output flow_op_t                       out_op,
    output index_result_t                  out_result,
    input  logic                           out_take,
    // Set of the op that follows the head, for the cache's tag stage
    output logic          [FLOW_SET_W-1:0] next_set,
    // Index write from the cache stage, in the cycle it takes an op
    input  index_write_t                   write,
    // Stash contents for the displacement and checker
    output logic          [FLOW_STASH-1:0] stash_used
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

  assign bank_read_en = i0_advance && i0_op_q.tracked;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_write_en[bank]   = clear_active_q || (write.row_valid && (write.right == 1'(bank)));
      bank_write_row[bank]  = clear_active_q ? clear_row_q : write.row;
      bank_write_data[bank] = clear_active_q ? '0 : write.data;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    mgd_ram_1r1w #(
        .DEPTH(FLOW_ROWS),
        .WIDTH(INDEX_ROW_W)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .read_en   (bank_read_en),
        .read_addr (bank == 0 ? i0_op_q.left_row : i0_op_q.right_row),
        .read_data (bank_read_data[bank]),
        .write_en  (bank_write_en[bank]),
        .write_addr(bank_write_row[bank]),
        .write_data(bank_write_data[bank])
    );
  end

  // Index write of the read cycle, which the read does not see
  logic last_write_valid_q;
  logic last_write_right_q;
  logic [FLOW_ROW_W-1:0] last_write_row_q;
  index_row_t last_write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid_q <= 1'b0;
    end else begin
      last_write_valid_q <= write.row_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_write_right_q <= write.right;
    last_write_row_q   <= write.row;
    last_write_data_q  <= write.data;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_valid_q <= '0;
    end else if (stash_write_q) begin
      stash_valid_q[stash_write_slot_q] <= stash_write_data_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_write_q) begin
      stash_q[stash_write_slot_q] <= stash_write_data_q;
    end
  end

  assign stash_used = stash_valid_q;

  // Rows as I1 sees them
  index_row_t i1_rows[2];
  index_row_t i1_rows_q[2];

  logic [FLOW_ROW_W-1:0] i1_row[2];

  assign i1_row[0] = i1_op_q.left_row;
  assign i1_row[1] = i1_op_q.right_row;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      i1_rows[bank] = i1_first_q ? bank_read_data[bank] : i1_rows_q[bank];
      if (last_write_valid_q && last_write_right_q == 1'(bank) &&
          last_write_row_q == i1_row[bank]) begin
        i1_rows[bank] = last_write_data_q;
      end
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
  // is written and has reached it through last_write, so the index write
  // never has a combinational path into I1
  assign i1_hold = i1_valid_q && i1_op_q.tracked && (|(i2_installs & i2_shares_row) ||
      (stash_write_q && (stash_write_data_q.left_row == i1_op_q.left_row ||
      stash_write_data_q.right_row == i1_op_q.right_row)));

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

  // Pick tree, node n has children 2n and 2n+1
  logic [2*LEAVES-1:1] node_match;
  logic [2*LEAVES-1:1][FLOW_RECORD_W-1:0] node_record;

  always_comb begin
    node_match  = '0;
    node_record = '0;
    for (int leaf = 0; leaf < CANDIDATES; leaf++) begin
      node_match[LEAVES+leaf]  = candidate_match[leaf];
      node_record[LEAVES+leaf] = candidate_record[leaf];
    end
    for (int node = LEAVES - 1; node >= 1; node--) begin
      node_match[node]  = node_match[2*node] || node_match[2*node+1];
      node_record[node] = node_match[2*node] ? node_record[2*node] : node_record[2*node+1];
    end
    found = node_match[1];
    found_record = node_record[1];
  end

  // Placement of a new flow: emptier row, left on a tie, then the stash
  logic [FLOW_RECORD_W:0] pool_next_q;
  logic pool_empty;
  logic [3:0] free_count[2];
  logic [2:0] free_slot[2];
  logic any_entry;
  logic place_right;
  logic stash_free;
  logic [STASH_W-1:0] stash_slot;
  place_e place;

  assign pool_empty = pool_next_q[FLOW_RECORD_W];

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

  // Records come from the pool as I2 is loaded
  logic pool_take;

  assign pool_take = i1_advance && i1_op_q.tracked && !found &&
      (place == PLACE_ROW || place == PLACE_STASH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_next_q <= '0;
    end else if (pool_take) begin
      pool_next_q <= pool_next_q + 1'b1;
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
    i1_out_result.record = found ? found_record : pool_next_q[FLOW_RECORD_W-1:0];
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

  assign next_set = i2_valid_q[1] ? i2_result_q[1].record[FLOW_SET_W-1:0] :
      i1_out_result.record[FLOW_SET_W-1:0];

  assign out_valid = i2_valid_q[0];
  assign out_op = i2_op_q[0];
  assign out_result = i2_result_q[0];

endmodule
