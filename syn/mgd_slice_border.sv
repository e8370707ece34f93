// Engine slice between registers that stand for its neighbours in the top
//
// Synthesis-only wrapper, so that every path across the slice's ports is
// timed from a register to a register. Each input comes from a register and
// each output ends in one, as at the packet buffer's read return, the
// dispatcher's job bus, the table manager, the carry pacer and the
// completion unit. The buffer's read grant is combinational in the top, so
// the buffer's read arbiter sits here with the slice as its last engine
// reader and the other readers and the writer's bank hold from registers.
module mgd_slice_border
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
#(
    localparam int unsigned READERS = SLICES + 1,
    localparam int unsigned READER_W = $clog2(READERS),
    localparam int unsigned OWN_READER = SLICES - 1
) (
    input logic clk,
    input logic rst_n,
    // Dispatcher
    input logic job_valid,
    output logic job_ready,
    input scan_job_t job,
    output logic job_credit,
    // Table manager
    input logic active_epoch,
    input logic [IMAGE_GEN_W-1:0] epoch_image_gen[EPOCHS],
    output logic [EPOCHS-1:0] epoch_busy,
    input table_write_t table_write,
    input logic [SEED_W-1:0] seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS],
    input port_range_t port_ranges[EPOCHS][PORT_RANGES],
    // Packet buffer
    input logic [READERS-1:0] other_read_valid,
    input logic [READERS-1:0] other_read_urgent,
    input logic [BANK_W-1:0] other_read_bank[READERS],
    input logic [BANKS-1:0] writer_read_hold,
    output logic [READERS-1:0] read_grant,
    output logic [BANKS-1:0] bank_read,
    output logic [READER_W-1:0] bank_reader[BANKS],
    output logic buffer_read_valid,
    output logic [CELL_W-1:0] buffer_read_cell,
    output logic buffer_read_urgent,
    input logic buffer_data_valid,
    input logic [DATA_W-1:0] buffer_data,
    input logic [CELL_W-1:0] buffer_data_next,
    // Completion unit
    output logic verdict_valid,
    input logic verdict_ready,
    output verdict_t verdict,
    // Carry pacer
    output logic carry_valid,
    output pkt_id_t carry_id,
    output job_tag_t carry_tag,
    output carry_t carry,
    // Counters
    output logic carry_mismatch_pulse,
    output logic scan_done_pulse,
    output logic [15:0] scan_overhead,
    output logic verdict_unrecorded_valid,
    output logic [EVENT_COUNT_W-1:0] verdict_unrecorded
);

  logic border_slice_job_valid_q;
  scan_job_t border_slice_job_q;
  logic border_slice_active_epoch_q;
  logic [IMAGE_GEN_W-1:0] border_slice_epoch_image_gen_q[EPOCHS];
  table_write_t border_slice_table_write_q;
  logic [SEED_W-1:0] border_slice_seeds_q[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
  port_range_t border_slice_port_ranges_q[EPOCHS][PORT_RANGES];
  logic [READERS-1:0] border_slice_other_read_valid_q;
  logic [READERS-1:0] border_slice_other_read_urgent_q;
  logic [BANK_W-1:0] border_slice_other_read_bank_q[READERS];
  logic [BANKS-1:0] border_slice_writer_read_hold_q;
  logic border_slice_buffer_data_valid_q;
  logic [DATA_W-1:0] border_slice_buffer_data_q;
  logic [CELL_W-1:0] border_slice_buffer_data_next_q;
  logic border_slice_verdict_ready_q;

  logic slice_job_ready;
  logic slice_job_credit;
  logic [EPOCHS-1:0] slice_epoch_busy;
  logic slice_read_valid;
  logic [CELL_W-1:0] slice_read_cell;
  logic slice_read_urgent;
  logic slice_read_ready;
  logic slice_verdict_valid;
  verdict_t slice_verdict;
  logic slice_carry_valid;
  pkt_id_t slice_carry_id;
  job_tag_t slice_carry_tag;
  carry_t slice_carry;
  logic slice_carry_mismatch;
  logic slice_scan_done;
  logic [15:0] slice_scan_overhead;
  logic slice_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] slice_unrecorded;

  logic [READERS-1:0] arbiter_valid;
  logic [READERS-1:0] arbiter_urgent;
  logic [BANK_W-1:0] arbiter_bank[READERS];
  logic [READERS-1:0] arbiter_grant;
  logic [BANKS-1:0] arbiter_bank_read;
  logic [READER_W-1:0] arbiter_bank_reader[BANKS];

  logic slice_border_job_ready_q;
  logic slice_border_job_credit_q;
  logic [EPOCHS-1:0] slice_border_epoch_busy_q;
  logic [READERS-1:0] slice_border_read_grant_q;
  logic [BANKS-1:0] slice_border_bank_read_q;
  logic slice_border_buffer_read_valid_q;
  logic slice_border_verdict_valid_q;
  logic slice_border_carry_valid_q;
  logic slice_border_carry_mismatch_pulse_q;
  logic slice_border_scan_done_pulse_q;
  logic slice_border_verdict_unrecorded_valid_q;
  logic [READER_W-1:0] slice_border_bank_reader_q[BANKS];
  logic [CELL_W-1:0] slice_border_buffer_read_cell_q;
  logic slice_border_buffer_read_urgent_q;
  verdict_t slice_border_verdict_q;
  pkt_id_t slice_border_carry_id_q;
  job_tag_t slice_border_carry_tag_q;
  carry_t slice_border_carry_q;
  logic [15:0] slice_border_scan_overhead_q;
  logic [EVENT_COUNT_W-1:0] slice_border_verdict_unrecorded_q;

  // Input registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      border_slice_job_valid_q <= 1'b0;
      border_slice_other_read_valid_q <= '0;
      border_slice_writer_read_hold_q <= '0;
      border_slice_buffer_data_valid_q <= 1'b0;
      border_slice_verdict_ready_q <= 1'b0;
    end else begin
      border_slice_job_valid_q <= job_valid;
      border_slice_other_read_valid_q <= other_read_valid;
      border_slice_writer_read_hold_q <= writer_read_hold;
      border_slice_buffer_data_valid_q <= buffer_data_valid;
      border_slice_verdict_ready_q <= verdict_ready;
    end
  end

  always_ff @(posedge clk) begin
    border_slice_job_q <= job;
    border_slice_active_epoch_q <= active_epoch;
    border_slice_epoch_image_gen_q <= epoch_image_gen;
    border_slice_table_write_q <= table_write;
    border_slice_seeds_q <= seeds;
    border_slice_port_ranges_q <= port_ranges;
    border_slice_other_read_urgent_q <= other_read_urgent;
    border_slice_other_read_bank_q <= other_read_bank;
    border_slice_buffer_data_q <= buffer_data;
    border_slice_buffer_data_next_q <= buffer_data_next;
  end

  mgd_engine_slice u_engine_slice (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid               (border_slice_job_valid_q),
      .job_ready               (slice_job_ready),
      .job                     (border_slice_job_q),
      .job_credit              (slice_job_credit),
      .active_epoch            (border_slice_active_epoch_q),
      .epoch_image_gen         (border_slice_epoch_image_gen_q),
      .epoch_busy              (slice_epoch_busy),
      .table_write             (border_slice_table_write_q),
      .seeds                   (border_slice_seeds_q),
      .port_ranges             (border_slice_port_ranges_q),
      .buffer_read_valid       (slice_read_valid),
      .buffer_read_cell        (slice_read_cell),
      .buffer_read_urgent      (slice_read_urgent),
      .buffer_read_ready       (slice_read_ready),
      .buffer_data_valid       (border_slice_buffer_data_valid_q),
      .buffer_data             (border_slice_buffer_data_q),
      .buffer_data_next        (border_slice_buffer_data_next_q),
      .verdict_valid           (slice_verdict_valid),
      .verdict_ready           (border_slice_verdict_ready_q),
      .verdict                 (slice_verdict),
      .carry_valid             (slice_carry_valid),
      .carry_id                (slice_carry_id),
      .carry_tag               (slice_carry_tag),
      .carry                   (slice_carry),
      .carry_mismatch_pulse    (slice_carry_mismatch),
      .scan_done_pulse         (slice_scan_done),
      .scan_overhead           (slice_scan_overhead),
      .verdict_unrecorded_valid(slice_unrecorded_valid),
      .verdict_unrecorded      (slice_unrecorded)
  );

  // Buffer read arbitration
  always_comb begin
    arbiter_valid = border_slice_other_read_valid_q;
    arbiter_urgent = border_slice_other_read_urgent_q;
    arbiter_bank = border_slice_other_read_bank_q;
    arbiter_valid[OWN_READER] = slice_read_valid;
    arbiter_urgent[OWN_READER] = slice_read_urgent;
    arbiter_bank[OWN_READER] = slice_read_cell[CELL_W-1-:BANK_W];
  end

  mgd_buffer_read_arbiter #(
      .READERS(READERS)
  ) u_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reader_arbiter_valid (arbiter_valid),
      .reader_arbiter_urgent(arbiter_urgent),
      .reader_arbiter_bank  (arbiter_bank),
      .writer_arbiter_hold  (border_slice_writer_read_hold_q),
      .arbiter_reader_grant (arbiter_grant),
      .arbiter_bank_read    (arbiter_bank_read),
      .arbiter_bank_reader  (arbiter_bank_reader)
  );

  assign slice_read_ready = arbiter_grant[OWN_READER];

  // Output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_border_job_ready_q <= 1'b0;
      slice_border_job_credit_q <= 1'b0;
      slice_border_epoch_busy_q <= '0;
      slice_border_read_grant_q <= '0;
      slice_border_bank_read_q <= '0;
      slice_border_buffer_read_valid_q <= 1'b0;
      slice_border_verdict_valid_q <= 1'b0;
      slice_border_carry_valid_q <= 1'b0;
      slice_border_carry_mismatch_pulse_q <= 1'b0;
      slice_border_scan_done_pulse_q <= 1'b0;
      slice_border_verdict_unrecorded_valid_q <= 1'b0;
    end else begin
      slice_border_job_ready_q <= slice_job_ready;
      slice_border_job_credit_q <= slice_job_credit;
      slice_border_epoch_busy_q <= slice_epoch_busy;
      slice_border_read_grant_q <= arbiter_grant;
      slice_border_bank_read_q <= arbiter_bank_read;
      slice_border_buffer_read_valid_q <= slice_read_valid;
      slice_border_verdict_valid_q <= slice_verdict_valid;
      slice_border_carry_valid_q <= slice_carry_valid;
      slice_border_carry_mismatch_pulse_q <= slice_carry_mismatch;
      slice_border_scan_done_pulse_q <= slice_scan_done;
      slice_border_verdict_unrecorded_valid_q <= slice_unrecorded_valid;
    end
  end

  always_ff @(posedge clk) begin
    slice_border_bank_reader_q <= arbiter_bank_reader;
    slice_border_buffer_read_cell_q <= slice_read_cell;
    slice_border_buffer_read_urgent_q <= slice_read_urgent;
    slice_border_verdict_q <= slice_verdict;
    slice_border_carry_id_q <= slice_carry_id;
    slice_border_carry_tag_q <= slice_carry_tag;
    slice_border_carry_q <= slice_carry;
    slice_border_scan_overhead_q <= slice_scan_overhead;
    slice_border_verdict_unrecorded_q <= slice_unrecorded;
  end

  assign job_ready = slice_border_job_ready_q;
  assign job_credit = slice_border_job_credit_q;
  assign epoch_busy = slice_border_epoch_busy_q;
  assign read_grant = slice_border_read_grant_q;
  assign bank_read = slice_border_bank_read_q;
  assign buffer_read_valid = slice_border_buffer_read_valid_q;
  assign verdict_valid = slice_border_verdict_valid_q;
  assign carry_valid = slice_border_carry_valid_q;
  assign carry_mismatch_pulse = slice_border_carry_mismatch_pulse_q;
  assign scan_done_pulse = slice_border_scan_done_pulse_q;
  assign verdict_unrecorded_valid = slice_border_verdict_unrecorded_valid_q;
  assign bank_reader = slice_border_bank_reader_q;
  assign buffer_read_cell = slice_border_buffer_read_cell_q;
  assign buffer_read_urgent = slice_border_buffer_read_urgent_q;
  assign verdict = slice_border_verdict_q;
  assign carry_id = slice_border_carry_id_q;
  assign carry_tag = slice_border_carry_tag_q;
  assign carry = slice_border_carry_q;
  assign scan_overhead = slice_border_scan_overhead_q;
  assign verdict_unrecorded = slice_border_verdict_unrecorded_q;

endmodule
