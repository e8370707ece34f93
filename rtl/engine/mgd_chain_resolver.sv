// Chain and suffix resolver: four chain lanes and their packet records.
//
// The window stage sends a packet context with the first window of each
// packet and the last stream bytes with its last window, and the records
// (mgd_chain_records) hand each lane its stage meta and the job's start
// carry. A continued flow's saved states and chunks come from the lanes' own
// registers, and each lane picks its own from all four, so no path runs from
// one lane's step into another lane's RAMs.
module mgd_chain_resolver
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Window stage
    input  scan_meta_t                           window_meta,
    input  scan_context_t                        window_context,
    input  scan_tail_t                           window_tail,
    // Detect stage
    input  lane_detect_t  [           LANES-1:0] detect,
    // Tables
    input  table_write_t                         table_write,
    input  logic          [          SEED_W-1:0] pair_seeds     [EPOCHS][MAX_LEVELS],
    input  logic          [          SEED_W-1:0] output_seeds   [EPOCHS][MAX_LEVELS],
    input  logic          [          SEED_W-1:0] suffix_seeds   [     3][    EPOCHS][MAX_LEVELS],
    // Events to the verdict unit
    output logic                                 scan_valid,
    output logic                                 scan_first,
    output logic                                 scan_last,
    output scan_packet_t                         scan_packet,
    output lane_event_t   [EVENTS_PER_CYCLE-1:0] scan_events,
    // Carry-out and statistics
    output logic                                 carry_valid,
    output pkt_id_t                              carry_id,
    output job_tag_t                             carry_tag,
    output carry_t                               carry,
    output logic                                 scan_done_pulse,
    output logic          [                15:0] scan_overhead
);

  scan_meta_t meta_detect;
  scan_meta_t meta_issue;
  scan_meta_t meta_result;
  scan_meta_t meta_list;
  scan_meta_t meta_event;
  logic [LANES-1:0] start_chunk_valid;
  logic [LANES-1:0][CHUNK_ADDR_W-1:0] start_chunk;
  logic start_forward_detect;
  logic [LANE_W-1:0] start_rotate_detect;
  logic [LANES-1:0] start_state_valid;
  logic [LANES-1:0][STATE_W-1:0] start_state;
  logic start_forward_issue;
  logic [LANE_W-1:0] start_rotate_issue;
  lane_carry_t [LANES-1:0] carry_lanes;
  lane_carry_t [LANES-1:0] saved_lanes;
  lane_event_t [LANES-1:0][EVENTS_PER_LANE-1:0] lane_events;

  mgd_chain_records u_records (
      .clk                 (clk),
      .rst_n               (rst_n),
      .window_meta         (window_meta),
      .window_context      (window_context),
      .window_tail         (window_tail),
      .meta_detect         (meta_detect),
      .meta_issue          (meta_issue),
      .meta_result         (meta_result),
      .meta_list           (meta_list),
      .meta_event          (meta_event),
      .start_chunk_valid   (start_chunk_valid),
      .start_chunk         (start_chunk),
      .start_forward_detect(start_forward_detect),
      .start_rotate_detect (start_rotate_detect),
      .start_state_valid   (start_state_valid),
      .start_state         (start_state),
      .start_forward_issue (start_forward_issue),
      .start_rotate_issue  (start_rotate_issue),
      .carry_lanes         (carry_lanes),
      .scan_valid          (scan_valid),
      .scan_first          (scan_first),
      .scan_last           (scan_last),
      .scan_packet         (scan_packet),
      .carry_valid         (carry_valid),
      .carry_id            (carry_id),
      .carry_tag           (carry_tag),
      .carry               (carry),
      .scan_done_pulse     (scan_done_pulse),
      .scan_overhead       (scan_overhead)
  );

  for (genvar a = 0; a < LANES; a++) begin : g_lane
    mgd_chain_lane #(
        .LANE(a)
    ) u_lane (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .meta_detect             (meta_detect),
        .detect                  (detect[a]),
        .carry_chunk_valid_detect(start_chunk_valid[a]),
        .carry_chunk_detect      (start_chunk[a]),
        .carry_forward_detect    (start_forward_detect),
        .carry_rotate_detect     (start_rotate_detect),
        .meta_issue              (meta_issue),
        .carry_state_valid_issue (start_state_valid[a]),
        .carry_state_issue       (start_state[a]),
        .carry_forward_issue     (start_forward_issue),
        .carry_rotate_issue      (start_rotate_issue),
        .saved_lanes             (saved_lanes),
        .meta_result             (meta_result),
        .carry_out               (carry_lanes[a]),
        .saved_carry             (saved_lanes[a]),
        .meta_list               (meta_list),
        .meta_event              (meta_event),
        .events                  (lane_events[a]),
        .table_write             (table_write),
        .pair_seeds              (pair_seeds),
        .output_seeds            (output_seeds),
        .suffix_seeds            (suffix_seeds)
    );
  end

  // Events in lane order
  always_comb begin
    for (int a = 0; a < LANES; a++) begin
      for (int s = 0; s < EVENTS_PER_LANE; s++) begin
        scan_events[a*EVENTS_PER_LANE+s] = lane_events[a][s];
      end
    end
  end

endmodule
