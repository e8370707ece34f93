// Return slots of the context cache. A lookup that goes back to the index
// takes a slot with its left row and fingerprint and keeps it until it
// leaves C1 with a result. A hit or replay of rows that have a lookup on its
// way back goes back behind it without rejecting anything, so packets of a
// flow reach the cache again in arrival order.
module mgd_flow_returns
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Op in C1
    input  logic                         c1_valid_q,
    input  kind_e                        c1_kind_q,
    /* verilator lint_off UNUSEDSIGNAL */  // rows, fingerprint and slot only
    input  flow_op_t                     c1_op_q,
    // Candidates for C1
    input  flow_op_t                     replay_op,
    input  flow_op_t                     in_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         take_replay,
    // Outcome of C1
    input  logic                         rematch_push,
    input  logic                         c1_finish,
    output logic                         c1_held,
    output logic                         return_take,
    output logic     [RETURN_SLOT_W-1:0] return_free_slot
);

  // Slots
  logic [RETURN_SLOTS-1:0] return_valid_q;
  logic [RETURN_SLOTS-1:0][FLOW_ROW_W-1:0] return_row_q;
  logic [RETURN_SLOTS-1:0][FLOW_FINGERPRINT_W-1:0] return_fingerprint_q;
  logic [RETURN_SLOTS-1:0][RETURN_SLOTS-1:0] return_after_q;
  logic [RETURN_SLOTS-1:0] return_same_rows;
  logic return_free_any;
  logic return_release;

  always_comb begin
    return_free_any  = 1'b0;
    return_free_slot = '0;
    for (int slot = RETURN_SLOTS - 1; slot >= 0; slot--) begin
      return_same_rows[slot] = return_valid_q[slot] &&
          return_row_q[slot] == c1_op_q.left_row &&
          return_fingerprint_q[slot] == c1_op_q.fingerprint;
      if (!return_valid_q[slot]) begin
        return_free_any  = 1'b1;
        return_free_slot = RETURN_SLOT_W'(slot);
      end
    end
  end

  // A returning lookup waits only for the slots that were taken before its
  // own. The hold is decided in C0 twice, once for each way the op in C1 can
  // end (it finishes and frees its slot, or it goes back and takes one), and
  // C1 picks the decision that matches the outcome of the op ahead, which
  // keeps the key compare off the hold.
  logic [RETURN_SLOTS-1:0] return_valid_finish;
  logic [RETURN_SLOTS-1:0] return_valid_back;
  logic [RETURN_SLOTS-1:0] return_valid_next;
  logic release_if_finish;
  logic take_if_back;
  logic [1:0] held_replay;
  logic [1:0] held_index;
  logic [1:0] c1_held_q;
  logic c1_ahead_back_q;

  assign release_if_finish = c1_valid_q && c1_kind_q != KIND_FILL && c1_op_q.returning;
  assign take_if_back = !c1_op_q.returning && return_free_any;

  always_comb begin
    return_valid_finish = return_valid_q;
    return_valid_back   = return_valid_q;
    if (release_if_finish) return_valid_finish[c1_op_q.return_slot] = 1'b0;
    if (take_if_back) return_valid_back[return_free_slot] = 1'b1;
    return_valid_next = return_valid_q;
    if (return_release) return_valid_next[c1_op_q.return_slot] = 1'b0;
    if (return_take) return_valid_next[return_free_slot] = 1'b1;
  end

  always_comb begin
    logic [RETURN_SLOTS-1:0] same_replay;
    logic [RETURN_SLOTS-1:0] same_index;
    logic [RETURN_SLOTS-1:0] replay_waits;
    logic [RETURN_SLOTS-1:0] index_waits;
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      if (take_if_back && return_free_slot == RETURN_SLOT_W'(slot)) begin
        same_replay[slot] = c1_op_q.left_row == replay_op.left_row &&
            c1_op_q.fingerprint == replay_op.fingerprint;
        same_index[slot] = c1_op_q.left_row == in_op.left_row &&
            c1_op_q.fingerprint == in_op.fingerprint;
      end else begin
        same_replay[slot] = return_row_q[slot] == replay_op.left_row &&
            return_fingerprint_q[slot] == replay_op.fingerprint;
        same_index[slot] = return_row_q[slot] == in_op.left_row &&
            return_fingerprint_q[slot] == in_op.fingerprint;
      end
    end
    // Slots each candidate waits for, then held under either outcome of C1
    replay_waits = replay_op.returning ? return_after_q[replay_op.return_slot] : same_replay;
    index_waits  = in_op.returning ? return_after_q[in_op.return_slot] : same_index;
    held_replay  = {|(replay_waits & return_valid_back), |(replay_waits & return_valid_finish)};
    held_index   = {|(index_waits & return_valid_back), |(index_waits & return_valid_finish)};
  end

  always_ff @(posedge clk) begin
    c1_held_q <= take_replay ? held_replay : held_index;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_ahead_back_q <= 1'b0;
    end else begin
      c1_ahead_back_q <= rematch_push;
    end
  end

  assign c1_held = c1_valid_q && c1_kind_q == KIND_HIT && c1_held_q[c1_ahead_back_q];
  assign return_take = rematch_push && !c1_op_q.returning && return_free_any;
  assign return_release = c1_finish && c1_op_q.returning;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= return_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (return_take) begin
      return_row_q[return_free_slot] <= c1_op_q.left_row;
      return_fingerprint_q[return_free_slot] <= c1_op_q.fingerprint;
      return_after_q[return_free_slot] <= return_same_rows;
    end
    if (return_release) begin
      for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
        return_after_q[slot][c1_op_q.return_slot] <= 1'b0;
      end
    end
  end
endmodule
