// Return slots of the flow tracker. Every lookup is given a slot when it is
// admitted, and it owns that slot until it leaves C1 with a result, so a
// lookup that goes back to the index always has a place to wait. The slot
// holds the whole lookup in a RAM, and an age matrix records, for every
// admitted lookup, the older lookups of its rows and fingerprint that are
// still in the tracker. A lookup is held while one of those holds its slot,
// and the lookups free to go back are offered to the index in turn.
module mgd_flow_returns
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // rows, slot and tracked bit of each op only
    // Admission from the hash stage
    input  flow_op_t                    admit_op,
    input  logic                        admit,
    output logic                        admit_credit,
    output logic     [      SLOT_W-1:0] admit_slot,
    // Lookups going back into the index, ahead of admissions
    output logic                        reentry_valid,
    input  logic                        reentry_take,
    output flow_op_t                    reentry_op,
    // Older lookups of the op in I1, for the index's I2 registers
    input  logic     [      SLOT_W-1:0] i1_slot,
    output logic     [RETURN_SLOTS-1:0] i1_before,
    output logic     [RETURN_SLOTS-1:0] slot_freed_q,
    // Cache stage
    input  logic                        head_valid,
    input  flow_op_t                    head_op,
    input  logic     [RETURN_SLOTS-1:0] head_before,
    input  flow_op_t                    replay_op,
    input  flow_op_t                    c1_op_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        take_replay,
    input  logic                        hold_take,
    output logic                        index_hold,
    output logic                        index_hold_wait,
    // C1
    input  logic                        c1_valid_q,
    input  kind_e                       c1_kind_q,
    input  logic                        c1_mismatch,
    input  logic                        c1_finish,
    input  logic                        rematch_push,
    input  flow_op_t                    rematch_op,
    output logic                        c1_held
);

  typedef struct packed {
    logic [FLOW_ROW_W-1:0] left_row;
    logic [FLOW_ROW_W-1:0] right_row;
    logic [FLOW_FINGERPRINT_W-1:0] fingerprint;
  } slot_rows_t;

  // Slot state
  logic [RETURN_SLOTS-1:0] used_q;
  logic [RETURN_SLOTS-1:0] back_q;
  logic [RETURN_SLOTS-1:0] waiting_q;
  logic [RETURN_SLOTS-1:0] rematched_q;
  logic [RETURN_SLOTS-1:0] tracked_q;
  slot_rows_t [RETURN_SLOTS-1:0] rows_q;
  logic [RETURN_SLOTS-1:0][RETURN_SLOTS-1:0] before_q;
  logic [RETURN_SLOTS-1:0] c1_onehot;
  logic c1_lookup;
  logic [RETURN_SLOTS-1:0] finish_onehot;
  logic [RETURN_SLOTS-1:0] push_onehot;
  logic [RETURN_SLOTS-1:0] pick_onehot;

  assign c1_lookup = c1_valid_q && c1_kind_q != KIND_FILL && c1_op_q.tracked;
  assign c1_onehot = c1_lookup ? RETURN_SLOTS'(1) << c1_op_q.slot : '0;
  assign finish_onehot = (c1_valid_q && c1_kind_q != KIND_FILL && c1_finish) ?
      RETURN_SLOTS'(1) << c1_op_q.slot : '0;
  assign push_onehot = rematch_push ? RETURN_SLOTS'(1) << c1_op_q.slot : '0;

  // Admission slot, picked a cycle ahead so the offer to the index holds
  // still. A slot frees only when its lookup leaves, so the pick stays free.
  logic admit_valid_q;
  logic [SLOT_W-1:0] admit_slot_q;
  logic [RETURN_SLOTS-1:0] admit_onehot;
  logic [RETURN_SLOTS-1:0] used_after_admit;
  logic pick_free_any;
  logic [SLOT_W-1:0] pick_free_slot;

  assign admit_onehot = admit ? RETURN_SLOTS'(1) << admit_slot_q : '0;
  assign used_after_admit = used_q | admit_onehot;

  always_comb begin
    pick_free_any  = 1'b0;
    pick_free_slot = '0;
    for (int slot = RETURN_SLOTS - 1; slot >= 0; slot--) begin
      if (!used_after_admit[slot]) begin
        pick_free_any  = 1'b1;
        pick_free_slot = SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_valid_q <= 1'b0;
      admit_slot_q  <= '0;
    end else if (admit || !admit_valid_q) begin
      admit_valid_q <= pick_free_any;
      admit_slot_q  <= pick_free_slot;
    end
  end

  assign admit_credit = admit_valid_q;
  assign admit_slot   = admit_slot_q;

  // Rows of a new lookup against the rows of every lookup in the tracker.
  // Only tracked lookups are ordered against each other.
  slot_rows_t admit_rows;
  logic [RETURN_SLOTS-1:0] admit_same;

  assign admit_rows = '{
          left_row: admit_op.left_row,
          right_row: admit_op.right_row,
          fingerprint: admit_op.fingerprint
      };

  always_comb begin
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      admit_same[slot] = used_q[slot] && tracked_q[slot] && admit_op.tracked &&
          rows_q[slot] == admit_rows;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      rows_q[admit_slot_q] <= admit_rows;
      tracked_q[admit_slot_q] <= admit_op.tracked;
    end
  end

  // Age matrix. A freed slot's column is cleared a cycle later, before the
  // slot can be admitted again and go back, so a reused slot is never taken
  // for an older lookup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_freed_q <= '0;
    end else begin
      slot_freed_q <= finish_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_q <= '0;
    end else begin
      for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
        if (admit && admit_slot_q == SLOT_W'(slot)) begin
          before_q[slot] <= admit_same & ~slot_freed_q;
        end else begin
          before_q[slot] <= before_q[slot] & ~slot_freed_q;
        end
      end
    end
  end

  assign i1_before = before_q[i1_slot] & ~slot_freed_q;

  // Slot flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      back_q <= '0;
      waiting_q <= '0;
      rematched_q <= '0;
    end else begin
      used_q <= (used_q | admit_onehot) & ~finish_onehot;
      back_q <= (back_q | push_onehot) & ~finish_onehot;
      waiting_q <= (waiting_q | push_onehot) & ~pick_onehot;
      if (rematch_push) begin
        rematched_q[c1_op_q.slot] <= c1_mismatch;
      end
    end
  end

  // A held lookup waits until no older lookup of its rows holds a slot. The
  // op in C1 counts as holding one, because it may go back this cycle.
  // C1's own registers arrive late, so we keep a copy of its slot, loaded
  // the way C1 loads its op, and make the pick both with and without the op
  // in C1. The late C1 valid only selects between the two.
  logic [SLOT_W-1:0] c1_slot_q;
  logic [RETURN_SLOTS-1:0] eligible_free;
  logic [RETURN_SLOTS-1:0] eligible_behind_c1;
  logic pick_any;
  logic [SLOT_W-1:0] pick_slot;
  logic pick;
  logic read_pending_q;
  logic reentry_valid_q;
  flow_op_t reentry_op_q;
  logic [$bits(flow_op_t)-1:0] slot_read_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_slot_q <= '0;
    end else begin
      c1_slot_q <= take_replay ? replay_op.slot : head_op.slot;
    end
  end

  always_comb begin
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      eligible_free[slot] = waiting_q[slot] && (rematched_q[slot] || !(|(before_q[slot] & back_q)));
      eligible_behind_c1[slot] = eligible_free[slot] &&
          (rematched_q[slot] || !before_q[slot][c1_slot_q]);
    end
  end

  // Round-robin pick from the slot after the last one picked. A fixed order
  // would let lookups in low slots that keep going back take every offer.
  logic [SLOT_W-1:0] last_pick_q;
  logic [RETURN_SLOTS-1:0] after_last;
  logic [RETURN_SLOTS-1:0] first_free;
  logic [RETURN_SLOTS-1:0] first_behind_c1;
  logic [SLOT_W-1:0] slot_free;
  logic [SLOT_W-1:0] slot_behind_c1;

  function automatic logic [RETURN_SLOTS-1:0] lowest_set(input logic [RETURN_SLOTS-1:0] bits);
    logic [RETURN_SLOTS-1:0] below;
    below = bits << 1;
    for (int span = 1; span < RETURN_SLOTS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic logic [RETURN_SLOTS-1:0] round_robin(input logic [RETURN_SLOTS-1:0] bits,
                                                          input logic [RETURN_SLOTS-1:0] after);
    return |(bits & after) ? lowest_set(bits & after) : lowest_set(bits);
  endfunction

  function automatic logic [SLOT_W-1:0] slot_number(input logic [RETURN_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] number;
    number = '0;
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      if (onehot[slot]) number = number | SLOT_W'(slot);
    end
    return number;
  endfunction

  always_comb begin
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      after_last[slot] = SLOT_W'(slot) > last_pick_q;
    end
  end

  assign first_free = round_robin(eligible_free, after_last);
  assign first_behind_c1 = round_robin(eligible_behind_c1, after_last);
  assign slot_free = slot_number(first_free);
  assign slot_behind_c1 = slot_number(first_behind_c1);
  assign pick_any = c1_lookup ? |eligible_behind_c1 : |eligible_free;
  assign pick_slot = c1_lookup ? slot_behind_c1 : slot_free;

  assign pick = pick_any && !read_pending_q && (!reentry_valid_q || reentry_take);
  assign pick_onehot = !pick ? '0 : c1_lookup ? first_behind_c1 : first_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_q <= SLOT_W'(RETURN_SLOTS - 1);
    end else if (pick) begin
      last_pick_q <= pick_slot;
    end
  end

  mgd_ram_1r1w #(
      .DEPTH(RETURN_SLOTS),
      .WIDTH($bits(flow_op_t))
  ) u_slot_ops (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (pick),
      .read_addr (pick_slot),
      .read_data (slot_read_raw),
      .write_en  (rematch_push),
      .write_addr(c1_op_q.slot),
      .write_data(rematch_op)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q  <= 1'b0;
      reentry_valid_q <= 1'b0;
    end else begin
      read_pending_q <= pick;
      if (read_pending_q) begin
        reentry_valid_q <= 1'b1;
      end else if (reentry_take) begin
        reentry_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      reentry_op_q <= flow_op_t'(slot_read_raw);
    end
  end

  assign reentry_valid = reentry_valid_q;
  assign reentry_op = reentry_op_q;

  // Hold of the op that enters C1 next, decided in C0 from the older
  // lookups registered with it. The op now in C1 either frees its slot or
  // goes back, so both outcomes are decided and C1 picks one with the
  // registered outcome, which keeps the key compare off the hold.
  logic [RETURN_SLOTS-1:0] replay_before;
  logic [RETURN_SLOTS-1:0] head_view;
  logic head_base;
  logic head_behind_c1;
  logic replay_base;
  logic replay_behind_c1;
  logic c1_outcome_open;
  logic [1:0] held_next;
  logic [1:0] c1_held_q;
  logic c1_forced_q;
  logic c1_ahead_back_q;

  assign replay_before = before_q[replay_op.slot] & ~slot_freed_q;
  assign head_view = head_before & ~slot_freed_q;
  assign head_base = |(head_view & back_q & ~c1_onehot);
  assign head_behind_c1 = |(head_view & c1_onehot);
  assign replay_base = |(replay_before & back_q & ~c1_onehot);
  assign replay_behind_c1 = |(replay_before & c1_onehot);
  assign held_next = take_replay ? {replay_base || replay_behind_c1, replay_base} :
      {head_base || head_behind_c1, head_base};

  // A hit from the index lane waits for the key compare in C1 like a
  // replay. Any other result is made in C0, so C0 holds it outright, or
  // waits a cycle while the hit ahead of it in C1 may still go back.
  assign c1_outcome_open = c1_lookup && !c1_held && c1_kind_q == KIND_HIT;
  assign index_hold = head_valid && head_op.tracked && (head_base || (head_behind_c1 && c1_held));
  assign index_hold_wait = head_valid && head_op.tracked && !head_base && head_behind_c1 &&
      c1_outcome_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_held_q <= '0;
      c1_forced_q <= 1'b0;
      c1_ahead_back_q <= 1'b0;
    end else begin
      c1_held_q <= held_next;
      c1_forced_q <= hold_take;
      c1_ahead_back_q <= rematch_push;
    end
  end

  assign c1_held = c1_valid_q &&
      ((c1_kind_q == KIND_HIT && c1_held_q[c1_ahead_back_q]) || c1_forced_q);

endmodule
