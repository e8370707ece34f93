// Where packets wait between the tracker and the slices, seen at the top's internal ports

module tb_rate_probe
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic queue_desc_valid,
    input logic queue_desc_ready,
    input pkt_desc_t queue_desc,
    input logic queue_desc_scan,
    input logic flow_desc_valid,
    input logic flow_desc_ready,
    input flow_desc_t flow_desc,
    input logic [SLICES-1:0] job_valid,
    input logic [SLICES-1:0] job_ready,
    input scan_job_t job,
    input logic [SLICES-1:0] verdict_valid,
    input logic [SLICES-1:0] finish_ok,
    input logic [SLICES-1:0] done,
    input verdict_t verdict[SLICES],
    input logic [SLICES-1:0] carry_valid,
    input pkt_id_t carry_id[SLICES],
    input logic [SLICES-1:0] paced_valid,
    input pkt_id_t paced_id[SLICES],
    input logic carry_read_valid,
    input logic carry_read_ready,
    input pkt_id_t carry_read_id,
    input logic carry_resp_valid,
    input pkt_id_t carry_resp_id,
    input logic carry_ack_valid,
    input pkt_id_t carry_ack_id,
    input logic completion_valid,
    input logic completion_ready,
    input logic direct_valid,
    input logic direct_ready,
    input logic [CELL_W:0] cells_used
);
  typedef logic [$bits(pkt_id_t)-1:0] id_bits_t;

  // Stage times of every packet in flight
  typedef struct {
    longint tracker_in;
    longint dispatcher_in;
    longint job;
    longint verdict;
    longint done;
    longint carry;
    longint paced;
    longint read;
    longint response;
    longint flow;
    int slice;
    bit continued;
    bit carry_out;
  } trace_t;

  typedef struct {
    longint count;
    longint sum;
    longint most;
  } spread_t;

  trace_t trace[id_bits_t];
  longint last_ack[longint];
  longint last_job_cycle[SLICES];
  longint previous_job[SLICES];
  longint reads_open, reads_open_most;
  longint quiet;
  bit reported;

  longint cycles, first_in, last_in;
  longint tracker_in, tracker_out, tracker_stalled, tracker_queue_most;
  longint dispatcher_stalled, direct_out, scan_in;
  longint jobs[SLICES], jobs_continued[SLICES], refused[SLICES], idle[SLICES];
  longint idle_with_waiting[SLICES], occupancy_sum[SLICES], occupancy_most[SLICES];
  longint verdict_held[SLICES], verdict_blocked[SLICES], carries[SLICES];
  longint in_slice[SLICES];
  longint waiting, waiting_sum, waiting_most, acks_pending, acks_pending_sum, acks_pending_most;
  longint carry_reads, carry_read_stalled, carry_resps, acks, completion_stalled;
  longint cells_most;
  spread_t tracker_wait, dispatch_wait, flow_hold_wait, slice_wait, scan_to_verdict;
  spread_t verdict_to_done, done_to_carry, carry_to_paced, paced_to_ack, job_to_ack;
  spread_t job_gap[SLICES];
  spread_t job_to_read, read_to_response, response_to_job;

  function automatic void add(ref spread_t spread, input longint value);
    spread.count++;
    spread.sum += value;
    if (value > spread.most) spread.most = value;
  endfunction

  function automatic string show(string name, spread_t spread);
    return $sformatf("  %-28s n %6d mean %8.1f max %6d", name, spread.count,
                     spread.count != 0 ? real'(spread.sum) / spread.count : 0.0, spread.most);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      trace.delete();
      last_ack.delete();
    end else begin
      cycles++;

      // Tracker input and output
      if (queue_desc_valid && queue_desc_ready) begin
        automatic id_bits_t id = queue_desc.id;
        trace[id] = '{tracker_in: cycles, dispatcher_in: -1, job: -1, verdict: -1, done: -1,
                      carry: -1, paced: -1, read: -1, response: -1, flow: -1, slice: -1,
                      continued: 0, carry_out: 0};
        tracker_in++;
        if (first_in == 0) first_in = cycles;
        last_in = cycles;
      end
      if (queue_desc_valid && !queue_desc_ready) tracker_stalled++;
      if (tracker_in - tracker_out > tracker_queue_most) tracker_queue_most = tracker_in - tracker_out;
      if (flow_desc_valid && flow_desc_ready) begin
        automatic id_bits_t id = flow_desc.desc.id;
        tracker_out++;
        if (trace.exists(id)) begin
          trace[id].dispatcher_in = cycles;
          trace[id].flow = flow_desc.tracked ? longint'(flow_desc.flow) : -1;
          trace[id].carry_out = flow_desc.carry_out_en;
          add(tracker_wait, cycles - trace[id].tracker_in);
        end
        if (flow_desc.scan) begin
          scan_in++;
          waiting++;
        end
      end
      if (flow_desc_valid && !flow_desc_ready) dispatcher_stalled++;
      if (direct_valid && direct_ready) direct_out++;

      // Jobs, verdicts and carries of each slice
      for (int slice = 0; slice < int'(SLICES); slice++) begin
        if (job_valid[slice] && job_ready[slice]) begin
          automatic id_bits_t id = job.id;
          jobs[slice]++;
          waiting--;
          in_slice[slice]++;
          if (job.continue_flow) jobs_continued[slice]++;
          if (last_job_cycle[slice] > 0) add(job_gap[slice], cycles - last_job_cycle[slice]);
          previous_job[slice] = last_job_cycle[slice];
          last_job_cycle[slice] = cycles;
          if (trace.exists(id)) begin
            automatic longint flow = trace[id].flow;
            automatic longint ready_at = trace[id].dispatcher_in;
            trace[id].job = cycles;
            trace[id].slice = slice;
            trace[id].continued = job.continue_flow;
            add(dispatch_wait, cycles - trace[id].dispatcher_in);
            if (trace[id].response >= 0) add(response_to_job, cycles - trace[id].response);
            if (trace[id].read >= 0 && last_job_cycle[slice] > 0)
              add(job_to_read, trace[id].read - previous_job[slice]);

            // Split the dispatcher wait at the acknowledge of the flow's previous carry
            if (flow >= 0 && last_ack.exists(flow) && last_ack[flow] > ready_at) begin
              add(flow_hold_wait, last_ack[flow] - ready_at);
              ready_at = last_ack[flow];
            end
            add(slice_wait, cycles - ready_at);
          end
        end
        if (job_valid[slice] && !job_ready[slice]) refused[slice]++;
        if (in_slice[slice] == 0) begin
          idle[slice]++;
          if (waiting > 0) idle_with_waiting[slice]++;
        end
        occupancy_sum[slice] += in_slice[slice];
        if (in_slice[slice] > occupancy_most[slice]) occupancy_most[slice] = in_slice[slice];
        if (verdict_valid[slice] && !finish_ok[slice]) verdict_held[slice]++;
        if (verdict_valid[slice] && finish_ok[slice] && !done[slice]) verdict_blocked[slice]++;
        if (verdict_valid[slice]) begin
          automatic id_bits_t id = verdict[slice].id;
          if (trace.exists(id) && trace[id].verdict < 0) begin
            trace[id].verdict = cycles;
            if (trace[id].job >= 0) add(scan_to_verdict, cycles - trace[id].job);
          end
        end
        if (done[slice]) begin
          automatic id_bits_t id = verdict[slice].id;
          in_slice[slice]--;
          if (trace.exists(id)) begin
            trace[id].done = cycles;
            if (trace[id].verdict >= 0) add(verdict_to_done, cycles - trace[id].verdict);
          end
        end
        if (carry_valid[slice]) begin
          automatic id_bits_t id = carry_id[slice];
          carries[slice]++;
          if (trace.exists(id)) trace[id].carry = cycles;
        end
        if (paced_valid[slice]) begin
          automatic id_bits_t id = paced_id[slice];
          acks_pending++;
          if (trace.exists(id)) begin
            trace[id].paced = cycles;
            if (trace[id].carry >= 0) add(carry_to_paced, cycles - trace[id].carry);
            if (trace[id].done >= 0 && trace[id].carry >= 0)
              add(done_to_carry, trace[id].carry - trace[id].done);
          end
        end
      end

      // Carry reads and acknowledges
      if (carry_read_valid && carry_read_ready) begin
        automatic id_bits_t id = carry_read_id;
        carry_reads++;
        reads_open++;
        if (reads_open > reads_open_most) reads_open_most = reads_open;
        if (trace.exists(id)) trace[id].read = cycles;
      end
      if (carry_read_valid && !carry_read_ready) carry_read_stalled++;
      if (carry_resp_valid) begin
        automatic id_bits_t id = carry_resp_id;
        carry_resps++;
        reads_open--;
        if (trace.exists(id)) begin
          trace[id].response = cycles;
          if (trace[id].read >= 0) add(read_to_response, cycles - trace[id].read);
        end
      end
      if (carry_ack_valid) begin
        automatic id_bits_t id = carry_ack_id;
        acks++;
        acks_pending--;
        if (trace.exists(id)) begin
          if (trace[id].paced >= 0) add(paced_to_ack, cycles - trace[id].paced);
          if (trace[id].job >= 0) add(job_to_ack, cycles - trace[id].job);
          if (trace[id].flow >= 0) last_ack[trace[id].flow] = cycles;
        end
      end
      if (completion_valid && !completion_ready) completion_stalled++;

      waiting_sum += waiting;
      if (waiting > waiting_most) waiting_most = waiting;
      acks_pending_sum += acks_pending;
      if (acks_pending > acks_pending_most) acks_pending_most = acks_pending;
      if (longint'(cells_used) > cells_most) cells_most = longint'(cells_used);

      // The summary is printed once the traffic has gone quiet, because a failing test
      // ends with $fatal, which skips final blocks
      quiet = (queue_desc_valid || flow_desc_valid || |job_valid || |verdict_valid) ? 0 : quiet + 1;
      if (quiet == 5000 && tracker_in != 0 && !reported) begin
        reported = 1;
        report();
      end
      if (quiet == 0) reported = 0;

      // A packet is forgotten once it has left the slice and its carry is acknowledged
      if (carry_ack_valid && trace.exists(carry_ack_id) && trace[carry_ack_id].done >= 0)
        trace.delete(carry_ack_id);
    end
  end

  function automatic void report();
    longint span = last_in > first_in ? last_in - first_in : 1;
    $display("rate probe: %0d cycles, %0d packets into the tracker over %0d cycles (%.3f a cycle), %0d out (%0d scanned)",
             cycles, tracker_in, span, real'(tracker_in) / span, tracker_out, scan_in);
    $display("  tracker: input refused %0d cycles, largest backlog %0d; dispatcher input refused %0d cycles; %0d direct",
             tracker_stalled, tracker_queue_most, dispatcher_stalled, direct_out);
    $display("  jobs waiting in the dispatcher: mean %.1f, largest %0d; carry writes waiting for an acknowledge: mean %.1f, largest %0d",
             real'(waiting_sum) / cycles, waiting_most, real'(acks_pending_sum) / cycles,
             acks_pending_most);
    $display("  carry reads %0d (refused %0d cycles), responses %0d, acknowledges %0d; completion refused %0d cycles; most cells in use %0d",
             carry_reads, carry_read_stalled, carry_resps, acks, completion_stalled, cells_most);
    for (int slice = 0; slice < int'(SLICES); slice++)
    $display("  slice %0d: %0d jobs (%0d continued), refused %0d cycles, empty %0d cycles (%0d of them with jobs waiting), mean %.1f packets inside (most %0d), verdict held for the flow %0d cycles, verdict not taken %0d cycles, %0d carries, job gap mean %.2f",
             slice, jobs[slice], jobs_continued[slice], refused[slice], idle[slice],
             idle_with_waiting[slice], real'(occupancy_sum[slice]) / cycles,
             occupancy_most[slice], verdict_held[slice], verdict_blocked[slice], carries[slice],
             job_gap[slice].count != 0 ? real'(job_gap[slice].sum) / job_gap[slice].count : 0.0);
    $display("  waits in cycles:");
    $display(show("tracker in to dispatcher", tracker_wait));
    $display(show("dispatcher in to job", dispatch_wait));
    $display(show("  of it, flow's carry ack", flow_hold_wait));
    $display(show("  of it, after that ack", slice_wait));
    $display(show("job to verdict valid", scan_to_verdict));
    $display(show("verdict valid to taken", verdict_to_done));
    $display(show("verdict taken to carry", done_to_carry));
    $display(show("carry to paced write", carry_to_paced));
    $display(show("paced write to ack", paced_to_ack));
    $display(show("job to ack", job_to_ack));
    $display(show("slice's last job to carry read", job_to_read));
    $display(show("carry read to response", read_to_response));
    $display(show("carry response to job", response_to_job));
    $display("  carry reads open at once: at most %0d", reads_open_most);
  endfunction
endmodule

bind mgd_top tb_rate_probe u_tb_rate_probe (
    .clk(clk),
    .rst_n(core_rst_n),
    .queue_desc_valid(queue_desc_valid),
    .queue_desc_ready(queue_desc_ready),
    .queue_desc(queue_desc),
    .queue_desc_scan(queue_desc_scan),
    .flow_desc_valid(flow_desc_valid),
    .flow_desc_ready(flow_desc_ready),
    .flow_desc(flow_desc),
    .job_valid(slice_job_valid),
    .job_ready(slice_job_ready),
    .job(dispatch_job),
    .verdict_valid(slice_verdict_valid),
    .finish_ok(slice_finish_ok),
    .done(slice_done),
    .verdict(slice_verdict),
    .carry_valid(slice_carry_valid),
    .carry_id(slice_carry_id),
    .paced_valid(paced_carry_valid),
    .paced_id(paced_carry_id),
    .carry_read_valid(carry_read_valid),
    .carry_read_ready(carry_read_ready),
    .carry_read_id(carry_read_id),
    .carry_resp_valid(carry_resp_valid),
    .carry_resp_id(carry_resp_id),
    .carry_ack_valid(carry_ack_valid),
    .carry_ack_id(carry_ack_id),
    .completion_valid(completion_valid),
    .completion_ready(completion_ready),
    .direct_valid(dispatch_direct_valid),
    .direct_ready(dispatch_direct_ready),
    .cells_used(buffer_cells_used)
);
