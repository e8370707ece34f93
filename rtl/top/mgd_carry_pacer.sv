// Carry write pacing between one engine slice and the flow tracker
//
// The tracker holds one carry write per slice and drains the holding
// registers round-robin, one a cycle. A write can wait there until the
// SLICES-th cycle after it, so a slice must leave SLICES + 1 cycles between
// two writes. A slice that finishes short packets back to back can write
// more often, so its writes wait here and leave at that pace.
//
// The slice has no ready for its carry-out, so the queue holds every write
// that can be outstanding. Each write belongs to a job place that the
// dispatcher frees only after the write's acknowledge, so a slice never has
// more than SLICE_JOBS writes between its carry-out and the tracker.
module mgd_carry_pacer
  import mgd_pkg::*;
#(
    parameter int unsigned DEPTH = SLICE_JOBS
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    in_valid,
    input  pkt_id_t in_id,
    input  job_tag_t in_tag,
    input  carry_t  in_carry,
    output logic    out_valid,
    output pkt_id_t out_id,
    output job_tag_t out_tag,
    output carry_t  out_carry
);

  localparam int unsigned GAP_W = $clog2(SLICES + 1);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    pkt_id_t id;
    job_tag_t tag;
    carry_t  carry;
  } write_t;

  write_t in_write;
  logic [$bits(write_t)-1:0] queue_data;
  logic queued;
  logic queue_push;
  logic queue_pop;
  logic hold_load;
  logic direct;
  logic hold_valid_q;
  write_t hold_q;
  logic [GAP_W-1:0] gap_q;
  /* verilator lint_off UNUSEDSIGNAL */  // room is bounded by the slice's jobs, checked by the checker
  logic in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] count;

  assign in_write.id = in_id;
  assign in_write.tag = in_tag;
  assign in_write.carry = in_carry;

  // The write that leaves next waits in its own register, so the outputs
  // come from flops rather than from the queue's read multiplexer. A write
  // that finds the queue empty and the register free or leaving skips the
  // queue, so the pace is the same as without the register.
  assign hold_load = !hold_valid_q || out_valid;
  assign queue_pop = queued && hold_load;
  assign direct = in_valid && hold_load && (count == '0);
  assign queue_push = in_valid && !direct;

  mgd_engine_queue #(
      .DEPTH(DEPTH),
      .WIDTH($bits(write_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (in_ready),
      .in_data  (in_write),
      .out_valid(queued),
      .out_ready(queue_pop),
      .out_data (queue_data),
      .count    (count)
  );

  // Next write out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= queued || direct;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      hold_q <= write_t'(queue_data);
    end else if (direct) begin
      hold_q <= in_write;
    end
  end

  // Cycles left before the next write may leave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (out_valid) begin
      gap_q <= GAP_W'(SLICES);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  assign out_valid = hold_valid_q && (gap_q == '0);
  assign out_id = hold_q.id;
  assign out_tag = hold_q.tag;
  assign out_carry = hold_q.carry;

endmodule
