// Table sweep: walks the index one entry every FLOW_SWEEP_INTERVAL cycles and
// frees the entries of flows idle past FLOW_TIMEOUT. The idle time comes from
// a last-seen array over record numbers, written for every tracked packet
// that leaves the tracker. An expired entry is freed through the index only
// while its record is not cached, has no write-back in flight and has seen no
// packet since its time was read.
module mgd_flow_sweep
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             ready,
    /* verilator lint_off UNUSEDSIGNAL */  // last-seen times and timeouts keep 24 bits
    input  logic         [             31:0] flow_timeout,
    input  logic         [             31:0] flow_sweep_interval,
    input  logic         [             63:0] time_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tracked packets leaving the tracker
    input  logic                             seen_valid,
    input  logic         [FLOW_RECORD_W-1:0] seen_record,
    // Cache and write-back view
    input  logic                             cached,
    output logic                             query_valid,
    output logic         [FLOW_RECORD_W-1:0] writeback_query,
    input  logic                             writeback_busy,
    // Index
    output logic                             probe,
    output logic                             free,
    output logic                             right,
    output logic         [   FLOW_ROW_W-1:0] row,
    output logic         [              2:0] slot,
    output logic                             busy,
    input  logic                             probe_done,
    /* verilator lint_off UNUSEDSIGNAL */  // the index compares the fingerprint
    input  index_entry_t                     entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             free_done
);

  typedef enum logic [2:0] {
    SWEEP_WAIT,
    SWEEP_PROBE,
    SWEEP_READ,
    SWEEP_AGE,
    SWEEP_DECIDE,
    SWEEP_FREE
  } sweep_state_e;

  sweep_state_e state_q;
  logic [31:0] timer_q;
  logic [FLOW_ROW_W+3:0] position_q;
  logic [FLOW_RECORD_W-1:0] record_q;
  logic step;
  logic next_position;

  // Registered settings
  logic [TIME_W-1:0] now_q;
  logic [TIME_W-1:0] expiry_q;
  logic timeout_on_q;
  logic interval_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      expiry_q <= '0;
      timeout_on_q <= 1'b0;
      interval_on_q <= 1'b0;
    end else begin
      now_q <= time_ns[TIME_SHIFT+:TIME_W];
      expiry_q <= time_ns[TIME_SHIFT+:TIME_W] - flow_timeout[TIME_W-1:0];
      timeout_on_q <= flow_timeout[TIME_W-1:0] != 0;
      interval_on_q <= flow_sweep_interval != 0;
    end
  end

  // Last-seen array
  logic seen_q;
  logic [FLOW_RECORD_W-1:0] seen_record_q;
  logic age_read;
  logic [TIME_W-1:0] age_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= seen_valid;
    end
  end

  always_ff @(posedge clk) begin
    seen_record_q <= seen_record;
  end

  assign age_read = state_q == SWEEP_READ;

  mgd_ram_1r1w #(
      .DEPTH(FLOW_RECORDS),
      .WIDTH(TIME_W)
  ) u_last_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (age_read),
      .read_addr (record_q),
      .read_data (age_data),
      .write_en  (seen_q),
      .write_addr(seen_record_q),
      .write_data(now_q)
  );

  // A packet of the record after its time was read keeps it. The write in
  // the read cycle is not seen by the read, so it is caught here too.
  logic touched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q <= 1'b0;
    end else if (age_read) begin
      touched_q <= seen_q && seen_record_q == record_q;
    end else if (seen_q && seen_record_q == record_q) begin
      touched_q <= 1'b1;
    end
  end

  // Idle past the timeout, with the same wrap as the cache's check
  logic [TIME_W-1:0] age_q;
  logic [TIME_W-1:0] idle_past_expiry;
  logic expired;

  always_ff @(posedge clk) begin
    if (state_q == SWEEP_AGE) begin
      age_q <= age_data;
    end
  end

  assign idle_past_expiry = expiry_q - age_q;
  assign expired = timeout_on_q && idle_past_expiry != 0 && !idle_past_expiry[TIME_W-1] &&
      !touched_q;

  // Record held by the cache, by set and tag
  logic cached_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cached_q <= 1'b0;
    end else begin
      cached_q <= cached;
    end
  end

  // Write-backs without their response, asked of the DRAM side
  logic writeback_busy_q;

  assign query_valid = state_q inside {SWEEP_READ, SWEEP_AGE, SWEEP_DECIDE, SWEEP_FREE};
  assign writeback_query = record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_busy_q <= 1'b0;
    end else begin
      writeback_busy_q <= writeback_busy;
    end
  end

  assign busy = cached_q || writeback_busy_q || touched_q;

  // Walk: one entry a step, left bank then right bank of each row
  assign step = state_q == SWEEP_WAIT && ready && interval_on_q && timeout_on_q &&
      timer_q >= flow_sweep_interval - 1;
  assign next_position = (state_q == SWEEP_PROBE && probe_done && !entry.valid) ||
      (state_q == SWEEP_DECIDE && !expired) || (state_q == SWEEP_FREE && free_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SWEEP_WAIT;
      timer_q <= '0;
      position_q <= '0;
    end else begin
      if (state_q == SWEEP_WAIT && !step) begin
        timer_q <= timer_q + 1'b1;
      end else begin
        timer_q <= '0;
      end
      if (next_position) begin
        position_q <= position_q + 1'b1;
      end
      case (state_q)
        SWEEP_WAIT: begin
          if (step) begin
            state_q <= SWEEP_PROBE;
          end
        end
        SWEEP_PROBE: begin
          if (probe_done) begin
            state_q <= entry.valid ? SWEEP_READ : SWEEP_WAIT;
          end
        end
        SWEEP_READ: begin
          state_q <= SWEEP_AGE;
        end
        SWEEP_AGE: begin
          state_q <= SWEEP_DECIDE;
        end
        SWEEP_DECIDE: begin
          state_q <= expired ? SWEEP_FREE : SWEEP_WAIT;
        end
        default: begin
          if (free_done) begin
            state_q <= SWEEP_WAIT;
          end
        end
      endcase
    end
  end

  // The record is reset, so the pending-write table compares it from
  // reset on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else if (state_q == SWEEP_PROBE && probe_done) begin
      record_q <= entry.record;
    end
  end

  assign probe = state_q == SWEEP_PROBE;
  assign free  = state_q == SWEEP_FREE;
  assign slot  = position_q[2:0];
  assign right = position_q[3];
  assign row   = position_q[FLOW_ROW_W+3:4];

endmodule
