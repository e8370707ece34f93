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
  logic [$bits(write_t)-1:0] out_data;
  write_t out_write;
  logic queued;
  logic [GAP_W-1:0] gap_q;
  /* verilator lint_off UNUSEDSIGNAL */  // room is bounded by the slice's jobs, checked by the checker
  logic in_ready;
  logic [COUNT_W-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_write.id = in_id;
  assign in_write.tag = in_tag;
  assign in_write.carry = in_carry;

  mgd_engine_queue #(
      .DEPTH(DEPTH),
      .WIDTH($bits(write_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_write),
      .out_valid(queued),
      .out_ready(out_valid),
      .out_data (out_data),
      .count    (count)
  );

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

  assign out_valid = queued && (gap_q == '0);
  assign out_write = write_t'(out_data);
  assign out_id = out_write.id;
  assign out_tag = out_write.tag;
  assign out_carry = out_write.carry;

endmodule
