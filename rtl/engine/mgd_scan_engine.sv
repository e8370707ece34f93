// Scan engine: the window feeder and the chunk and short detectors of the
// four lanes. Lane a looks at stream position 4t + a, so its window is bytes
// a to a + 3 of the seven-byte window. We also keep the slice's verdict queue
// reservations and epoch use counts here, next to the job take and scan start
// that move them, so that no input reaches an output within the unit.
module mgd_scan_engine
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // Jobs
    input  logic                            job_valid,
    output logic                            job_ready,
    input  scan_job_t                       job,
    input  logic                            active_epoch,
    input  logic          [IMAGE_GEN_W-1:0] epoch_image_gen     [EPOCHS],
    output logic                            job_pop,
    output logic                            carry_mismatch_pulse,
    // Packet buffer
    output logic                            buffer_read_valid,
    output logic          [     CELL_W-1:0] buffer_read_cell,
    output logic                            buffer_read_urgent,
    input  logic                            buffer_read_ready,
    input  logic                            buffer_data_valid,
    input  logic          [     DATA_W-1:0] buffer_data,
    input  logic          [     CELL_W-1:0] buffer_data_next,
    // Verdicts leaving the slice
    input  logic                            verdict_pop,
    input  logic                            verdict_epoch,
    output logic          [     EPOCHS-1:0] epoch_busy,
    // Tables
    input  table_write_t                    table_write,
    input  logic          [     SEED_W-1:0] chunk_seeds         [EPOCHS][MAX_LEVELS],
    input  logic          [     SEED_W-1:0] short2_seeds        [EPOCHS][MAX_LEVELS],
    input  logic          [     SEED_W-1:0] short3_seeds        [EPOCHS][MAX_LEVELS],
    // Window stage
    output scan_meta_t                      window_meta,
    output scan_context_t                   window_context,
    output scan_tail_t                      window_tail,
    // Detect stage
    output lane_detect_t  [      LANES-1:0] detect
);

  localparam int unsigned BUSY_W = $clog2(SLICE_PACKETS + 1);

  logic [WINDOW_BYTES*8-1:0] window_bytes;
  logic window_lane_epoch;
  scan_meta_t lane_meta;
  logic job_take;
  logic job_take_epoch;
  logic scan_start_allow;
  logic scan_start;

  mgd_scan_feeder u_feeder (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_valid           (job_valid),
      .job_ready           (job_ready),
      .job                 (job),
      .active_epoch        (active_epoch),
      .epoch_image_gen     (epoch_image_gen),
      .job_take            (job_take),
      .job_take_epoch      (job_take_epoch),
      .job_pop             (job_pop),
      .carry_mismatch_pulse(carry_mismatch_pulse),
      .buffer_read_valid   (buffer_read_valid),
      .buffer_read_cell    (buffer_read_cell),
      .buffer_read_urgent  (buffer_read_urgent),
      .buffer_read_ready   (buffer_read_ready),
      .buffer_data_valid   (buffer_data_valid),
      .buffer_data         (buffer_data),
      .buffer_data_next    (buffer_data_next),
      .scan_start_allow    (scan_start_allow),
      .scan_start          (scan_start),
      .window_meta         (window_meta),
      .window_lane_epoch   (window_lane_epoch),
      .window_bytes        (window_bytes),
      .window_context      (window_context),
      .window_tail         (window_tail)
  );

  // Verdict queue reservations
  // A packet takes an entry when its scan starts and gives it back when its
  // verdict leaves the slice.
  logic [INFLIGHT_W-1:0] inflight_q;

  assign scan_start_allow = (inflight_q < INFLIGHT_W'(VERDICT_QUEUE_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(scan_start) - INFLIGHT_W'(verdict_pop);
    end
  end

  // Epoch use
  // The busy flags are registered from the next counts, so they change in
  // the same cycle as the counts would.
  logic [BUSY_W-1:0] epoch_count_q[EPOCHS];

  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    logic take;
    logic leave;
    logic [BUSY_W-1:0] count_next;

    assign take  = job_take && (job_take_epoch == 1'(e));
    assign leave = verdict_pop && (verdict_epoch == 1'(e));
    assign count_next = epoch_count_q[e] + BUSY_W'(take) - BUSY_W'(leave);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_count_q[e] <= '0;
        epoch_busy[e] <= 1'b0;
      end else begin
        epoch_count_q[e] <= count_next;
        epoch_busy[e] <= (count_next != '0);
      end
    end
  end

  always_comb begin
    lane_meta = window_meta;
    lane_meta.epoch = window_lane_epoch;
  end

  for (genvar a = 0; a < LANES; a++) begin : g_lane
    mgd_scan_lane #(
        .LANE(a)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .window_meta (lane_meta),
        .lane_bytes  (window_bytes[a*8+:LANES*8]),
        .table_write (table_write),
        .chunk_seeds (chunk_seeds),
        .short2_seeds(short2_seeds),
        .short3_seeds(short3_seeds),
        .detect      (detect[a])
    );
  end

endmodule
