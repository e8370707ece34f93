// Bound checker of mgd_flow_returns: slots for every lookup that goes back,
// and order by admission within rows and fingerprint
module mgd_flow_returns_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  admit,
    input logic     [SLOT_W-1:0] admit_slot,
    input flow_op_t              admit_op,
    input logic                  reentry_valid,
    input logic                  reentry_take,
    input flow_op_t              reentry_op,
    input logic     [SLOT_W-1:0] i1_slot,
    input logic     [RETURN_SLOTS-1:0] i1_before,
    input logic     [RETURN_SLOTS-1:0][RETURN_SLOTS-1:0] before_q,
    input logic                  c1_valid_q,
    input kind_e                 c1_kind_q,
    input flow_op_t              c1_op_q,
    input logic     [SLOT_W-1:0] c1_slot_q,
    input logic                  c1_mismatch,
    input logic                  c1_finish,
    input logic                  rematch_push
);

  // Pick wait bound of the formal proof, one pick of every other slot at two
  // cycles each. Cycles in which the index holds back an offered re-entry
  // are not counted.
  localparam int unsigned PICK_WAIT_MAX = 2 * RETURN_SLOTS;

  // Own record of every slot, with an admission count that never wraps in a
  // simulation
  longint admitted;
  longint age[RETURN_SLOTS];
  logic [RETURN_SLOTS-1:0] used;
  logic [RETURN_SLOTS-1:0] back;
  logic [RETURN_SLOTS-1:0] waiting;
  logic [RETURN_SLOTS-1:0] mismatched;
  logic [RETURN_SLOTS-1:0] tracked;
  logic [FLOW_ROW_W-1:0] left_row[RETURN_SLOTS];
  logic [FLOW_ROW_W-1:0] right_row[RETURN_SLOTS];
  logic [FLOW_FINGERPRINT_W-1:0] fingerprint[RETURN_SLOTS];
  logic result;
  logic older_holder;

  assign result = c1_valid_q && c1_kind_q != KIND_FILL && c1_finish;

  always_comb begin
    older_holder = 1'b0;
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      if (SLOT_W'(slot) != c1_op_q.slot && back[slot] && tracked[slot] && c1_op_q.tracked &&
          left_row[slot] == c1_op_q.left_row && right_row[slot] == c1_op_q.right_row &&
          fingerprint[slot] == c1_op_q.fingerprint && age[slot] < age[c1_op_q.slot]) begin
        older_holder = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted <= 0;
      used <= '0;
      back <= '0;
      waiting <= '0;
    end else begin
      if (result) begin
        used[c1_op_q.slot] <= 1'b0;
        back[c1_op_q.slot] <= 1'b0;
      end
      if (rematch_push) begin
        back[c1_op_q.slot] <= 1'b1;
        waiting[c1_op_q.slot] <= 1'b1;
        mismatched[c1_op_q.slot] <= c1_mismatch;
      end
      if (reentry_take) begin
        waiting[reentry_op.slot] <= 1'b0;
      end
      if (admit) begin
        admitted <= admitted + 1;
        used[admit_slot] <= 1'b1;
        age[admit_slot] <= admitted;
        tracked[admit_slot] <= admit_op.tracked;
        left_row[admit_slot] <= admit_op.left_row;
        right_row[admit_slot] <= admit_op.right_row;
        fingerprint[admit_slot] <= admit_op.fingerprint;
      end
    end
  end

  // A lookup is admitted only into a free slot, and one that goes back
  // always finds its own slot unused by any other lookup
  a_admit_free :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !used[admit_slot]);
  a_back_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rematch_push |-> used[c1_op_q.slot] && !waiting[c1_op_q.slot]);
  a_reentry_waited :
  assert property (@(posedge clk) disable iff (!rst_n)
      reentry_take |-> used[reentry_op.slot] && back[reentry_op.slot]);

  // No result while an older lookup of the same rows and fingerprint holds
  // its slot
  a_result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) result |-> !older_holder);

  // The pick's copy of C1's slot names the op in C1
  a_c1_slot_copy :
  assert property (@(posedge clk) disable iff (!rst_n) c1_valid_q |-> c1_slot_q == c1_op_q.slot);

  // Rows of the age matrix
  function automatic logic same_rows(input int slot, input int other);
    return tracked[slot] && tracked[other] && left_row[slot] == left_row[other] &&
        right_row[slot] == right_row[other] && fingerprint[slot] == fingerprint[other];
  endfunction

  logic row_stray;
  logic column_left;

  always_comb begin
    row_stray = 1'b0;
    column_left = 1'b0;
    for (int other = 0; other < RETURN_SLOTS; other++) begin
      if (i1_before[other] && !(used[other] && age[other] < age[i1_slot] &&
                                same_rows(int'(i1_slot), other))) begin
        row_stray = 1'b1;
      end
      if (before_q[other][admit_slot]) column_left = 1'b1;
    end
  end

  // The age row read in I1 lists only older lookups of the same rows and
  // fingerprint that are still in the tracker, and a slot's column is clear
  // when the slot is taken again
  a_age_row_older :
  assert property (@(posedge clk) disable iff (!rst_n) used[i1_slot] |-> !row_stray);
  a_taken_slot_clear :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> !column_left);

  // Wait of a lookup in its slot once its older lookups have left the slots
  // and C1. A false match may re-enter at once.
  logic [RETURN_SLOTS-1:0] older_back;
  logic [RETURN_SLOTS-1:0] pickable;
  logic port_held;
  int unsigned pick_wait[RETURN_SLOTS];

  assign port_held = reentry_valid && !reentry_take;

  always_comb begin
    for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
      older_back[slot] = 1'b0;
      for (int other = 0; other < RETURN_SLOTS; other++) begin
        if (other != slot && used[other] && age[other] < age[slot] && same_rows(slot, other) &&
            (back[other] || (c1_valid_q && c1_kind_q != KIND_FILL &&
                             c1_op_q.slot == SLOT_W'(other)))) begin
          older_back[slot] = 1'b1;
        end
      end
      pickable[slot] = waiting[slot] && (mismatched[slot] || !older_back[slot]) &&
          !(reentry_valid && reentry_op.slot == SLOT_W'(slot));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < RETURN_SLOTS; slot++) pick_wait[slot] <= 0;
    end else begin
      for (int slot = 0; slot < RETURN_SLOTS; slot++) begin
        if (!pickable[slot]) pick_wait[slot] <= 0;
        else if (!port_held) pick_wait[slot] <= pick_wait[slot] + 1;
      end
    end
  end

  for (genvar slot = 0; slot < RETURN_SLOTS; slot++) begin : g_pick
    a_pick_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) pick_wait[slot] < PICK_WAIT_MAX);
  end

endmodule

bind mgd_flow_returns mgd_flow_returns_chk u_flow_returns_chk (
    .clk(clk),
    .rst_n(rst_n),
    .admit(admit),
    .admit_slot(admit_slot),
    .admit_op(admit_op),
    .reentry_valid(reentry_valid),
    .reentry_take(reentry_take),
    .reentry_op(reentry_op),
    .i1_slot(i1_slot),
    .i1_before(i1_before),
    .before_q(before_q),
    .c1_valid_q(c1_valid_q),
    .c1_kind_q(c1_kind_q),
    .c1_op_q(c1_op_q),
    .c1_slot_q(c1_slot_q),
    .c1_mismatch(c1_mismatch),
    .c1_finish(c1_finish),
    .rematch_push(rematch_push)
);
