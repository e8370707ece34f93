// Routed scan engine from unknown register state through reset
module tb_gate_scan_engine;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_engine_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned SEEDS_W = EPOCHS * MAX_LEVELS * SEED_W;

  logic clk;
  logic rst_n;
  logic job_valid;
  logic job_ready;
  scan_job_t job;
  logic active_epoch;
  logic [EPOCHS*IMAGE_GEN_W-1:0] epoch_image_gen;
  logic job_pop;
  logic carry_mismatch_pulse;
  logic buffer_read_valid;
  logic [CELL_W-1:0] buffer_read_cell;
  logic buffer_read_urgent;
  logic buffer_read_ready;
  logic buffer_data_valid;
  logic [DATA_W-1:0] buffer_data;
  logic [CELL_W-1:0] buffer_data_next;
  logic verdict_pop;
  logic verdict_epoch;
  logic [EPOCHS-1:0] epoch_busy;
  table_write_t table_write;
  logic [SEEDS_W-1:0] chunk_seeds;
  logic [SEEDS_W-1:0] short2_seeds;
  logic [SEEDS_W-1:0] short3_seeds;
  scan_meta_t window_meta;
  scan_context_t window_context;
  scan_tail_t window_tail;
  lane_detect_t [LANES-1:0] detect;
  int errors;

  // The image generations and seeds are unpacked arrays in the RTL and flat
  // ports in the netlist
  mgd_scan_engine dut (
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
      .verdict_epoch       (verdict_epoch),
      .epoch_busy          (epoch_busy),
      .table_write         (table_write),
      .chunk_seeds         (chunk_seeds),
      .short2_seeds        (short2_seeds),
      .short3_seeds        (short3_seeds),
      .window_meta         (window_meta),
      .window_context      (window_context),
      .window_tail         (window_tail),
      .detect              (detect)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: handshakes, the job queue's pop, pulses, the urgent
  // read flag, the epoch use flags, the window strobes and the hit flags of
  // every lane
  function automatic logic [7*LANES+EPOCHS+7:0] control_outputs();
    logic [7*LANES-1:0] hits;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      hits[7*lane+:7] = {
        detect[lane].chunk_hit,
        detect[lane].chunk_start,
        detect[lane].short2_hit,
        detect[lane].short3_hit,
        detect[lane].short1_out.valid,
        detect[lane].short2_out.valid,
        detect[lane].short3_out.valid
      };
    end
    return {
      job_ready,
      job_pop,
      carry_mismatch_pulse,
      buffer_read_valid,
      buffer_read_urgent,
      epoch_busy,
      window_meta.valid,
      window_meta.first,
      window_meta.last,
      hits
    };
  endfunction

  // Idle inputs and the table write strobe are known, and every payload,
  // seed and image generation is left unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = 'x;
    active_epoch = 1'b0;
    epoch_image_gen = 'x;
    buffer_read_ready = 1'b1;
    buffer_data_valid = 1'b0;
    buffer_data = 'x;
    buffer_data_next = 'x;
    verdict_pop = 1'b0;
    verdict_epoch = 1'b0;
    table_write = 'x;
    table_write.valid = 1'b0;
    chunk_seeds = 'x;
    short2_seeds = 'x;
    short3_seeds = 'x;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
