// Engine slice: scan engine, chain and suffix resolver, and rule and verdict
// unit, with the verdict queue and the epoch use counts.
//
// A packet takes a verdict queue entry when its scan starts and gives it back
// when its verdict leaves, so the verdict unit, which cannot be stalled, never
// finds the queue full. The queue holds as many packets as the pipeline does
// at one packet every two cycles, and sits in a RAM. The epoch use counts run
// from the take of a job to the departure of its verdict. The scan engine
// keeps both counts, and we only tell it which verdicts leave.
module mgd_engine_slice
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Jobs from the dispatcher
    input logic job_valid,
    output logic job_ready,
    input scan_job_t job,
    output logic job_credit,
    // Epochs and tables
    input logic active_epoch,
    input logic [IMAGE_GEN_W-1:0] epoch_image_gen[EPOCHS],
    output logic [EPOCHS-1:0] epoch_busy,
    input table_write_t table_write,
    input logic [SEED_W-1:0] seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS],
    input port_range_t port_ranges[EPOCHS][PORT_RANGES],
    // Packet buffer read port
    output logic buffer_read_valid,
    output logic [CELL_W-1:0] buffer_read_cell,
    output logic buffer_read_urgent,
    input logic buffer_read_ready,
    input logic buffer_data_valid,
    input logic [DATA_W-1:0] buffer_data,
    input logic [CELL_W-1:0] buffer_data_next,
    // Verdicts
    output logic verdict_valid,
    input logic verdict_ready,
    output verdict_t verdict,
    // Carry-out to the flow tracker
    output logic carry_valid,
    output pkt_id_t carry_id,
    output job_tag_t carry_tag,
    output carry_t carry,
    // Statistics
    output logic carry_mismatch_pulse,
    output logic scan_done_pulse,
    output logic [15:0] scan_overhead,
    output logic verdict_unrecorded_valid,
    output logic [EVENT_COUNT_W-1:0] verdict_unrecorded
);

  localparam int unsigned VERDICT_COUNT_W = $clog2(VERDICT_QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Seeds per detector

  logic [SEED_W-1:0] detector_seeds[HASHED_DETECTORS][EPOCHS][MAX_LEVELS];
  logic [SEED_W-1:0] suffix_seeds[3][EPOCHS][MAX_LEVELS];

  always_comb begin
    for (int d = 0; d < HASHED_DETECTORS; d++) begin
      for (int e = 0; e < EPOCHS; e++) begin
        for (int l = 0; l < MAX_LEVELS; l++) begin
          detector_seeds[d][e][l] = seeds[e][d][l];
        end
      end
    end
    for (int j = 0; j < 3; j++) begin
      suffix_seeds[j] = detector_seeds[int'(TABLE_SUFFIX1)+j];
    end
  end

  // ---------------------------------------------------------------------------
  // Scan engine

  logic job_pop;
  logic verdict_pop;
  scan_meta_t window_meta;
  scan_context_t window_context;
  scan_tail_t window_tail;
  lane_detect_t [LANES-1:0] detect;

  mgd_scan_engine u_scan_engine (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job                 (job),
      .active_epoch        (active_epoch),
      .epoch_image_gen     (epoch_image_gen),
      .job_pop             (job_pop),
      .carry_mismatch_pulse(carry_mismatch_pulse),
      .buffer_read_valid   (buffer_read_valid),
      .buffer_read_cell    (buffer_read_cell),
      .buffer_read_urgent  (buffer_read_urgent),
      .buffer_read_ready   (buffer_read_ready),
      .buffer_data_valid   (buffer_data_valid),
      .buffer_data         (buffer_data),
      .buffer_data_next    (buffer_data_next),
      .verdict_pop         (verdict_pop),
      .verdict_epoch       (verdict.epoch),
      .epoch_busy          (epoch_busy),
      .table_write         (table_write),
      .chunk_seeds         (detector_seeds[int'(TABLE_CHUNK)]),
      .short2_seeds        (detector_seeds[int'(TABLE_SHORT2)]),
      .short3_seeds        (detector_seeds[int'(TABLE_SHORT3)]),
      .window_meta         (window_meta),
      .window_context      (window_context),
      .window_tail         (window_tail),
      .detect              (detect)
  );

  // The dispatcher counts the job queue's free places. A pop returns one a
  // cycle later from the scan engine's flop, which keeps the cell walk off
  // the dispatcher's issue path.
  assign job_credit = job_pop;

  // ---------------------------------------------------------------------------
  // Chain and suffix resolver

  logic scan_valid;
  logic scan_first;
  logic scan_last;
  scan_packet_t scan_packet;
  lane_event_t [EVENTS_PER_CYCLE-1:0] scan_events;

  mgd_chain_resolver u_resolver (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_meta    (window_meta),
      .window_context (window_context),
      .window_tail    (window_tail),
      .detect         (detect),
      .table_write    (table_write),
      .pair_seeds     (detector_seeds[int'(TABLE_PAIR)]),
      .output_seeds   (detector_seeds[int'(TABLE_OUTPUT)]),
      .suffix_seeds   (suffix_seeds),
      .scan_valid     (scan_valid),
      .scan_first     (scan_first),
      .scan_last      (scan_last),
      .scan_packet    (scan_packet),
      .scan_events    (scan_events),
      .carry_valid    (carry_valid),
      .carry_id       (carry_id),
      .carry_tag      (carry_tag),
      .carry          (carry),
      .scan_done_pulse(scan_done_pulse),
      .scan_overhead  (scan_overhead)
  );

  // ---------------------------------------------------------------------------
  // Rule and verdict unit

  logic unit_verdict_valid;
  verdict_t unit_verdict;

  mgd_verdict_unit u_verdict_unit (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .scan_valid              (scan_valid),
      .scan_first              (scan_first),
      .scan_last               (scan_last),
      .scan_packet             (scan_packet),
      .scan_events             (scan_events),
      .port_ranges             (port_ranges),
      .verdict_valid           (unit_verdict_valid),
      .verdict                 (unit_verdict),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded      (verdict_unrecorded)
  );

  // ---------------------------------------------------------------------------
  // Verdict queue

  /* verilator lint_off UNUSEDSIGNAL */  // queue status is read by the bound checker
  logic verdict_in_ready;
  logic [VERDICT_COUNT_W-1:0] verdict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_queue #(
      .DEPTH(VERDICT_QUEUE_DEPTH),
      .WIDTH($bits(verdict_t))
  ) u_verdict_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (unit_verdict_valid),
      .in_ready (verdict_in_ready),
      .in_data  (unit_verdict),
      .out_valid(verdict_valid),
      .out_ready(verdict_ready),
      .out_data (verdict),
      .count    (verdict_count)
  );

  assign verdict_pop = verdict_valid && verdict_ready;

endmodule
