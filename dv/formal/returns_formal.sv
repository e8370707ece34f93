// Formal environment of the flow tracker's return slots
module returns_formal
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic                          clk,
    input logic                          admit_request,
    input logic [        FLOW_ROW_W-1:0] admit_left_row,
    input logic [        FLOW_ROW_W-1:0] admit_right_row,
    input logic [FLOW_FINGERPRINT_W-1:0] admit_fingerprint,
    input logic                          admit_tracked,
    input logic                          reentry_accept,
    input logic [            SLOT_W-1:0] i1_pick,
    input logic                          head_offer,
    input logic [            SLOT_W-1:0] head_slot,
    input logic                          parked_take,
    input logic [            SLOT_W-1:0] parked_slot,
    input logic [                   2:0] decision,
    input logic                          key_mismatch
);

  localparam int unsigned PICK_WAIT_MAX = 2 * RETURN_SLOTS;

  localparam logic [2:0] DECIDE_WAIT = 3'd0;
  localparam logic [2:0] DECIDE_PASS = 3'd1;
  localparam logic [2:0] DECIDE_HIT = 3'd2;
  localparam logic [2:0] DECIDE_INSTALL = 3'd3;
  localparam logic [2:0] DECIDE_HOLD = 3'd4;
  localparam logic [2:0] DECIDE_PARK = 3'd5;

  typedef enum logic [2:0] {
    AT_FREE,
    AT_INDEX,
    AT_PARKED,
    AT_C1,
    AT_SLOT
  } place_e;

  typedef struct packed {
    logic [FLOW_ROW_W-1:0] left_row;
    logic [FLOW_ROW_W-1:0] right_row;
    logic [FLOW_FINGERPRINT_W-1:0] fingerprint;
  } rows_t;

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Unit under proof
  logic admit;
  logic admit_credit;
  logic [SLOT_W-1:0] admit_slot;
  flow_op_t admit_op;
  logic reentry_valid;
  logic reentry_take;
  flow_op_t reentry_op;
  logic [SLOT_W-1:0] i1_slot;
  logic [RETURN_SLOTS-1:0] i1_before;
  logic [RETURN_SLOTS-1:0] slot_freed_q;
  logic head_valid;
  flow_op_t head_op;
  logic [RETURN_SLOTS-1:0] head_before;
  flow_op_t replay_op;
  flow_op_t c1_op_q;
  logic take_replay;
  logic hold_take;
  logic index_hold;
  logic index_hold_wait;
  logic c1_valid_q;
  kind_e c1_kind_q;
  logic c1_mismatch;
  logic c1_finish;
  logic rematch_push;
  flow_op_t rematch_op;
  logic c1_held;

  mgd_flow_returns u_returns (
      .clk(clk),
      .rst_n(rst_n),
      .admit_op(admit_op),
      .admit(admit),
      .admit_credit(admit_credit),
      .admit_slot(admit_slot),
      .reentry_valid(reentry_valid),
      .reentry_take(reentry_take),
      .reentry_op(reentry_op),
      .i1_slot(i1_slot),
      .i1_before(i1_before),
      .slot_freed_q(slot_freed_q),
      .head_valid(head_valid),
      .head_op(head_op),
      .head_before(head_before),
      .replay_op(replay_op),
      .c1_op_q(c1_op_q),
      .take_replay(take_replay),
      .hold_take(hold_take),
      .index_hold(index_hold),
      .index_hold_wait(index_hold_wait),
      .c1_valid_q(c1_valid_q),
      .c1_kind_q(c1_kind_q),
      .c1_mismatch(c1_mismatch),
      .c1_finish(c1_finish),
      .rematch_push(rematch_push),
      .rematch_op(rematch_op),
      .c1_held(c1_held)
  );

  // Own record of each slot: where its lookup is, its rows, and which
  // lookups in the other slots were admitted before it
  place_e place_q[RETURN_SLOTS];
  rows_t rows_q[RETURN_SLOTS];
  logic [RETURN_SLOTS-1:0] tracked_q;
  logic [RETURN_SLOTS-1:0] back_q;
  logic [RETURN_SLOTS-1:0] mismatched_q;
  logic [1:0] rejects_q[RETURN_SLOTS];
  logic [RETURN_SLOTS-1:0] older_q[RETURN_SLOTS];
  logic [RETURN_SLOTS-1:0] used;
  rows_t admit_rows;

  always_comb begin
    for (int slot = 0; slot < RETURN_SLOTS; slot++) used[slot] = place_q[slot] != AT_FREE;
  end

  assign admit_rows = '{
          left_row: admit_left_row,
          right_row: admit_right_row,
          fingerprint: admit_fingerprint
      };

  function automatic flow_op_t slot_op(input logic [SLOT_W-1:0] slot);
    flow_op_t op;
    op = '0;
    op.slot = slot;
    op.tracked = tracked_q[slot];
    op.left_row = rows_q[slot].left_row;
    op.right_row = rows_q[slot].right_row;
    op.fingerprint = rows_q[slot].fingerprint;
    op.reject_count = rejects_q[slot];
    return op;
  endfunction

  // Same rows and fingerprint, both tracked
  function automatic logic same_rows(input logic [SLOT_W-1:0] first,
                                     input logic [SLOT_W-1:0] second);
    return tracked_q[first] && tracked_q[second] && rows_q[first] == rows_q[second];
  endfunction

  // Hash stage and index
  assign admit = admit_request;
  assign reentry_take = reentry_accept;

  always_comb begin
    admit_op = '0;
    admit_op.tracked = admit_tracked;
    admit_op.left_row = admit_left_row;
    admit_op.right_row = admit_right_row;
    admit_op.fingerprint = admit_fingerprint;
    admit_op.slot = admit_slot;
  end

  // The index copies a lookup's age row in I1 and clears the bits of slots
  // as they free, as the unit does to its own row, so the row that reaches
  // C0 equals the unit's row of that slot. The environment reads it there
  // through the I1 port, and the I1 port is free in every other cycle.
  assign head_valid = head_offer;
  assign head_op = slot_op(head_slot);
  assign head_before = i1_before;
  assign i1_slot = head_offer ? head_slot : i1_pick;

  // Cache stage: parked lookups first, then the head of the index
  logic in_take;
  logic c1_next;
  kind_e kind_next;
  logic [SLOT_W-1:0] slot_next;
  logic [SLOT_W-1:0] c1_slot_q;
  logic give_up;

  assign take_replay = parked_take;
  assign replay_op = slot_op(parked_slot);
  assign in_take = head_offer && !parked_take && decision != DECIDE_WAIT;
  assign hold_take = in_take && decision == DECIDE_HOLD;
  assign c1_next = parked_take || (in_take && decision != DECIDE_PARK);
  assign slot_next = parked_take ? parked_slot : head_slot;
  assign kind_next = parked_take ? KIND_HIT : (decision == DECIDE_HIT) ? KIND_HIT :
      (decision == DECIDE_INSTALL) ? KIND_INSTALL : KIND_PASS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_kind_q <= KIND_PASS;
      c1_slot_q <= '0;
    end else begin
      c1_valid_q <= c1_next;
      c1_kind_q <= kind_next;
      c1_slot_q <= slot_next;
    end
  end

  // C1 as the RTL decides it, with the key compare free
  assign c1_op_q = slot_op(c1_slot_q);
  assign c1_mismatch = c1_valid_q && c1_kind_q == KIND_HIT && !c1_held && key_mismatch;
  assign give_up = c1_mismatch && rejects_q[c1_slot_q] == 2'(REJECTS);
  assign c1_finish = c1_valid_q && ((c1_kind_q == KIND_PASS && !c1_held) ||
      (c1_kind_q != KIND_PASS && !c1_mismatch && !c1_held) || give_up);
  assign rematch_push = (c1_held || c1_mismatch) && !give_up;

  always_comb begin
    rematch_op = c1_op_q;
    if (!c1_held) rematch_op.reject_count = c1_op_q.reject_count + 1'b1;
  end

  // Slot records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
        place_q[slot] <= AT_FREE;
        older_q[slot] <= '0;
        rejects_q[slot] <= '0;
      end
      tracked_q <= '0;
      back_q <= '0;
      mismatched_q <= '0;
    end else begin
      if (parked_take) place_q[parked_slot] <= AT_C1;
      if (in_take) place_q[head_slot] <= (decision == DECIDE_PARK) ? AT_PARKED : AT_C1;

      if (c1_valid_q && c1_finish) begin
        place_q[c1_slot_q] <= AT_FREE;
        back_q[c1_slot_q] <= 1'b0;
      end
      if (rematch_push) begin
        place_q[c1_slot_q] <= AT_SLOT;
        back_q[c1_slot_q] <= 1'b1;
        mismatched_q[c1_slot_q] <= c1_mismatch;
        rejects_q[c1_slot_q] <= rematch_op.reject_count;
      end

      if (reentry_take) place_q[reentry_op.slot] <= AT_INDEX;

      if (admit) begin
        place_q[admit_slot] <= AT_INDEX;
        rows_q[admit_slot] <= admit_rows;
        tracked_q[admit_slot] <= admit_tracked;
        rejects_q[admit_slot] <= '0;
        older_q[admit_slot] <= used;
        for (int slot = 0; slot < RETURN_SLOTS; slot++) older_q[slot][admit_slot] <= 1'b0;
      end
    end
  end

  // Hash stage, index and cache stage: admission only with a credit and
  // never beside a re-entry, I1 and C0 only for lookups in the index, the
  // parked lane only for parked lookups. C0 holds exactly when the unit says
  // so, waits rather than make a result C0 decides while the hit ahead may
  // go back, passes an untracked lookup and parks only a tracked one.
  always_comb begin
    if (rst_n) begin
      assume (!admit_request || (admit_credit && !reentry_accept));
      assume (!reentry_accept || reentry_valid);
      assume (!head_offer || place_q[head_slot] == AT_INDEX);
      assume (!parked_take || place_q[parked_slot] == AT_PARKED);
      assume (decision <= DECIDE_PARK);
      assume (32'(head_slot) < RETURN_SLOTS && 32'(parked_slot) < RETURN_SLOTS &&
          32'(i1_pick) < RETURN_SLOTS);
      if (head_offer) begin
        assume (index_hold == (decision == DECIDE_HOLD));
        assume (!index_hold_wait || !(decision inside {DECIDE_PASS, DECIDE_INSTALL}));
        assume (tracked_q[head_slot] || decision inside {DECIDE_WAIT, DECIDE_PASS});
      end
    end else begin
      assume (!admit_request && !reentry_accept && !head_offer && !parked_take);
    end
  end

  // Older lookups of a slot's rows and fingerprint that hold their slots, or
  // are in C1 and may go back in this cycle
  logic [RETURN_SLOTS-1:0] older_back;

  always_comb begin
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      older_back[slot] = 1'b0;
      for (int other = 0; other < RETURN_SLOTS; other++) begin
        if (other != slot && older_q[slot][other] && same_rows(SLOT_W'(slot), SLOT_W'(other)) &&
            (back_q[other] || (c1_valid_q && c1_slot_q == SLOT_W'(other)))) begin
          older_back[slot] = 1'b1;
        end
      end
    end
  end

  // Slot handling of the unit itself
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (admit) a_admit_free : assert (!used[admit_slot]);
      if (reentry_valid) a_reentry_waited : assert (place_q[reentry_op.slot] == AT_SLOT);
    end
  end

  // No result while an older lookup of the same rows and fingerprint holds
  // its slot
  logic result_behind_back;
  logic [RETURN_SLOTS-1:0] row_stray;

  always_comb begin
    result_behind_back = 1'b0;
    row_stray = '0;
    for (int other = 0; other < RETURN_SLOTS; other++) begin
      if (SLOT_W'(other) != c1_slot_q && back_q[other] && older_q[c1_slot_q][other] &&
          same_rows(c1_slot_q, SLOT_W'(other))) begin
        result_behind_back = 1'b1;
      end
      row_stray[other] = i1_before[other] && !(used[other] && older_q[i1_slot][other] &&
          same_rows(i1_slot, SLOT_W'(other)));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && c1_valid_q && c1_finish) a_result_in_order : assert (!result_behind_back);
  end

  // The age row of a lookup lists only older lookups of its rows and
  // fingerprint still in their slots, and a slot taken again is on no row
  always_ff @(posedge clk) begin
    if (rst_n && used[i1_slot]) begin
      a_age_row_older : assert (row_stray == '0);
      if (admit) a_taken_slot_clear : assert (!i1_before[admit_slot]);
    end
  end

`ifdef RETURNS_PICK
  // A lookup waiting in its slot whose older lookups of its rows have left
  // the slots and C1 is offered to the index within PICK_WAIT_MAX cycles.
  // Cycles in which the index holds back an offered re-entry are not
  // counted, as in the checker.
  logic [3:0] pick_wait_q[RETURN_SLOTS];
  logic port_held;

  assign port_held = reentry_valid && !reentry_take;

  for (genvar slot = 0; slot < RETURN_SLOTS; slot++) begin : g_pick
    logic pickable;

    assign pickable = place_q[slot] == AT_SLOT && (mismatched_q[slot] || !older_back[slot]) &&
        !(reentry_valid && reentry_op.slot == SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) pick_wait_q[slot] <= '0;
      else if (!pickable) pick_wait_q[slot] <= '0;
      else if (!port_held && pick_wait_q[slot] != '1) begin
        pick_wait_q[slot] <= pick_wait_q[slot] + 1'b1;
      end
    end

    // Each pick ahead of the slot costs two counted cycles, and a picked
    // lookup is offered after one more
    logic [SLOT_W-1:0] ahead;

    assign ahead = SLOT_W'(slot) - u_returns.last_pick_q - 1'b1;

    always_ff @(posedge clk) begin
      if (rst_n) a_pick_wait_bound : assert (32'(pick_wait_q[slot]) < PICK_WAIT_MAX);
      if (rst_n && pickable && u_returns.waiting_q[slot]) begin
        i_pick_turn :
        assert (32'(pick_wait_q[slot]) + 2 * 32'(ahead) + 32'(u_returns.read_pending_q) <=
                2 * (RETURN_SLOTS - 1));
      end
      if (rst_n && pickable && !u_returns.waiting_q[slot]) begin
        i_pick_read :
        assert (u_returns.read_pending_q && 32'(pick_wait_q[slot]) < PICK_WAIT_MAX);
      end
    end
  end
`endif

endmodule
