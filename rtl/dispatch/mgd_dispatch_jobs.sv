// Issued jobs on their way to the slices, with the carry reads they wait on
//
// A job enters the job queue at its second issue stage, and a job that
// starts from the flow's carry also queues a read of it. The job leaves the
// queue with its carry response into one output register, which drives the
// job bus of every slice. The job spent a credit of its slice at issue, so it
// has a place in the slice's queue and is taken in the cycle it is offered.
// Both queues present their heads from registers, because the carry reads
// and the sent flags leave the unit.
module mgd_dispatch_jobs
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Issued jobs
    input  logic                               issue_valid,
    input  job_out_t                           issue_job,
    input  flow_handle_t                       issue_flow,
    output logic         [$clog2(DEPTH+1)-1:0] job_count,
    output logic         [$clog2(DEPTH+1)-1:0] request_count,

    // Carry reads
    output logic         carry_read_valid,
    input  logic         carry_read_ready,
    output flow_handle_t carry_read_flow,
    output pkt_id_t      carry_read_id,
    input  logic         carry_resp_valid,
    input  pkt_id_t      carry_resp_id,
    input  carry_t       carry_resp,

    // Slices, and the job leaving the queue for each
    output logic      [SLICES-1:0] job_valid,
    output scan_job_t              job,
    output logic      [SLICES-1:0] job_sent
);

  logic job_out_valid;
  logic [$bits(job_out_t)-1:0] job_out_data;
  job_out_t job_head;
  logic job_pop;
  logic carry_ok;
  logic [SLICES-1:0] job_next_valid;
  scan_job_t job_next;
  /* verilator lint_off UNUSEDSIGNAL */  // room is reserved at issue, checked by the checker
  logic job_in_ready;
  logic request_in_ready;
  logic response_in_ready;
  logic [$clog2(DEPTH+1)-1:0] response_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$bits(carry_request_t)-1:0] request_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue's own valid, checked against carry_read_valid
  logic request_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(DEPTH+1)-1:0] request_count_next;
  logic carry_read_valid_q;
  logic response_valid;
  logic [$bits(carry_response_t)-1:0] response_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the response ID is checked against the job by the checker
  carry_response_t response_head;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queues
  mgd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(job_out_t)),
      .OUTPUT_REGISTER(1'b1)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid),
      .in_ready(job_in_ready),
      .in_data(issue_job),
      .out_valid(job_out_valid),
      .out_ready(job_pop),
      .out_data(job_out_data),
      .count(job_count)
  );

  mgd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(carry_request_t)),
      .OUTPUT_REGISTER(1'b1)
  ) u_carry_requests (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_valid && issue_job.needs_carry),
      .in_ready(request_in_ready),
      .in_data({issue_flow, issue_job.job.id}),
      .out_valid(request_valid),
      .out_ready(carry_read_ready),
      .out_data(request_out),
      .count(request_count)
  );

  // Read valid from a register, worked out from the count the queue takes next
  assign request_count_next = request_count
      + $bits(request_count)'(issue_valid && issue_job.needs_carry && request_in_ready)
      - $bits(request_count)'(carry_read_valid && carry_read_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_read_valid_q <= 1'b0;
    end else begin
      carry_read_valid_q <= request_count_next != '0;
    end
  end

  assign carry_read_valid = carry_read_valid_q;
  assign {carry_read_flow, carry_read_id} = request_out;

  // Every read waits for its response with a job in the job queue, so this
  // queue cannot overflow although responses have no backpressure.
  mgd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(carry_response_t))
  ) u_carry_responses (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(carry_resp_valid),
      .in_ready(response_in_ready),
      .in_data({carry_resp_id, carry_resp}),
      .out_valid(response_valid),
      .out_ready(job_pop && job_head.needs_carry),
      .out_data(response_out),
      .count(response_count)
  );

  assign response_head = carry_response_t'(response_out);

  // Output register. It alone drives the job bus of all slices, so the
  // queue's read select stays inside this module.
  assign job_head = job_out_t'(job_out_data);
  assign carry_ok = !job_head.needs_carry || response_valid;
  assign job_pop = job_out_valid && carry_ok;

  always_comb begin
    job_next = job_head.job;
    if (job_head.needs_carry) begin
      job_next.carry_in = response_head.carry;
    end
    job_next_valid = job_pop ? job_head.slice : '0;
  end

  assign job_sent = job_next_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= '0;
    end else begin
      job_valid <= job_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      job <= job_next;
    end
  end

endmodule
