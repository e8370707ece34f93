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
    input logic                  reentry_take,
    input flow_op_t              reentry_op,
    input logic                  c1_valid_q,
    input kind_e                 c1_kind_q,
    input flow_op_t              c1_op_q,
    input logic                  c1_finish,
    input logic                  rematch_push
);

  // Own record of every slot, with an admission count that never wraps in a
  // simulation
  longint admitted;
  longint age[RETURN_SLOTS];
  logic [RETURN_SLOTS-1:0] used;
  logic [RETURN_SLOTS-1:0] back;
  logic [RETURN_SLOTS-1:0] waiting;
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

endmodule

bind mgd_flow_returns mgd_flow_returns_chk u_flow_returns_chk (
    .clk(clk),
    .rst_n(rst_n),
    .admit(admit),
    .admit_slot(admit_slot),
    .admit_op(admit_op),
    .reentry_take(reentry_take),
    .reentry_op(reentry_op),
    .c1_valid_q(c1_valid_q),
    .c1_kind_q(c1_kind_q),
    .c1_op_q(c1_op_q),
    .c1_finish(c1_finish),
    .rematch_push(rematch_push)
);
