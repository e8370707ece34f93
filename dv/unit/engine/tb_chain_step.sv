// Chain step against the longest-suffix states of gen_chain_step.py
module tb_chain_step;

  localparam int unsigned STATES = 32768;
  localparam int unsigned STATE_W = 18;
  localparam int unsigned RANGES = 16;
  localparam int unsigned EPOCHS = 2;
  localparam int unsigned ROW_W = STATE_W + 32 + 1;
  localparam int unsigned ADDR_W = $clog2(STATES);
  localparam int unsigned MAX_STEPS = 1 << 14;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  typedef struct packed {
    logic [STATE_W-1:0] lo;
    logic [STATE_W-1:0] hi;
    logic [STATE_W-1:0] target;
  } range_t;

  // Layout of one line of chain_step_steps.hex
  typedef struct packed {
    logic [28:0] pad;
    logic [3:0] gap;
    logic first;
    logic epoch;
    logic take;
    logic preload_valid;
    logic [STATE_W-1:0] preload;
    logic [31:0] chunk;
    logic [RANGES-1:0] range_valid;
    range_t [RANGES-1:0] ranges;
    logic default_valid;
    logic [STATE_W-1:0] default_state;
    logic old_valid;
    logic [STATE_W-1:0] old_state;
    logic new_valid;
    logic [STATE_W-1:0] new_state;
  } step_t;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT
  logic step_valid;
  logic step_take;
  logic step_epoch;
  logic [31:0] step_chunk;
  logic [RANGES-1:0] step_range_valid;
  logic [RANGES-1:0][STATE_W-1:0] step_range_lo;
  logic [RANGES-1:0][STATE_W-1:0] step_range_hi;
  logic [RANGES-1:0][STATE_W-1:0] step_range_target;
  logic step_default_valid;
  logic [STATE_W-1:0] step_default;
  logic preload;
  logic preload_valid;
  logic [STATE_W-1:0] preload_state;
  logic result_valid;
  logic result_take;
  logic result_old_valid;
  logic [STATE_W-1:0] result_old;
  logic result_new_valid;
  logic [STATE_W-1:0] result_new;
  logic result_continued;
  logic [STATE_W-1:0] carry_state;
  logic write_valid;
  logic write_epoch;
  logic [ADDR_W-1:0] write_addr;
  logic [ROW_W-1:0] write_row;

  mgd_chain_step #(
      .STATES (STATES),
      .STATE_W(STATE_W),
      .RANGES (RANGES),
      .EPOCHS (EPOCHS)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .step_valid        (step_valid),
      .step_take         (step_take),
      .step_last         (1'b0),
      .step_keep         (1'b0),
      .step_epoch        (step_epoch),
      .step_chunk        (step_chunk),
      .step_range_valid  (step_range_valid),
      .step_range_lo     (step_range_lo),
      .step_range_hi     (step_range_hi),
      .step_range_target (step_range_target),
      .step_default_valid(step_default_valid),
      .step_default      (step_default),
      .preload           (preload),
      .preload_valid     (preload_valid),
      .preload_state     (preload_state),
      .result_valid      (result_valid),
      .result_take       (result_take),
      .result_old_valid  (result_old_valid),
      .result_old        (result_old),
      .result_new_valid  (result_new_valid),
      .result_new        (result_new),
      .result_continued  (result_continued),
      .saved_valid       (),
      .saved_state       (),
      .carry_state       (carry_state),
      .write_valid       (write_valid),
      .write_epoch       (write_epoch),
      .write_addr        (write_addr),
      .write_row         (write_row)
  );

  // Stimulus files
  logic [ROW_W-1:0] rows[EPOCHS*STATES];
  step_t steps[MAX_STEPS];
  logic [31:0] step_count_file[1];
  int unsigned step_count;

  // Expected results in step order
  step_t expected[$];
  int unsigned checked;
  int unsigned continued;
  int unsigned range_steps;
  int unsigned errors;

  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      step_t want;
      if (expected.size() == 0) begin
        $error("result with no step outstanding");
        errors++;
      end else begin
        want = expected.pop_front();
        if (result_take !== want.take || result_old_valid !== want.old_valid ||
            result_new_valid !== want.new_valid ||
            (want.old_valid && result_old !== want.old_state) ||
            (want.new_valid && result_new !== want.new_state) ||
            carry_state !== (want.new_valid ? want.new_state : '0)) begin
          $error(
              "step %0d: take %0b old %0b:%0d new %0b:%0d, expected take %0b old %0b:%0d new %0b:%0d",
              checked, result_take, result_old_valid, result_old, result_new_valid, result_new,
              want.take, want.old_valid, want.old_state, want.new_valid, want.new_state);
          errors++;
        end
        checked++;
        if (result_continued) continued++;
        if (want.take && want.range_valid != '0) range_steps++;
      end
    end
  end

  // Table writes
  logic load_busy[EPOCHS];

  task automatic load_epoch(input int epoch);
    load_busy[epoch] = 1'b1;
    for (int unsigned a = 0; a < STATES; a++) begin
      write_valid <= 1'b1;
      write_epoch <= 1'(epoch);
      write_addr  <= ADDR_W'(a);
      write_row   <= rows[epoch*STATES+a];
      @(posedge clk);
    end
    write_valid <= 1'b0;
    write_row   <= 'x;
    load_busy[epoch] = 1'b0;
  endtask

  task automatic idle_step();
    step_valid <= 1'b0;
    step_take <= 1'bx;
    step_chunk <= 'x;
    step_range_valid <= 'x;
    preload <= 1'b0;
    preload_valid <= 1'bx;
    preload_state <= 'x;
  endtask

  task automatic drive_step(input step_t step);
    step_valid <= 1'b1;
    step_take <= step.take;
    step_epoch <= step.epoch;
    step_chunk <= step.chunk;
    step_range_valid <= step.range_valid;
    for (int r = 0; r < RANGES; r++) begin
      step_range_lo[r] <= step.ranges[r].lo;
      step_range_hi[r] <= step.ranges[r].hi;
      step_range_target[r] <= step.ranges[r].target;
    end
    step_default_valid <= step.default_valid;
    step_default <= step.default_state;
    preload <= step.first;
    preload_valid <= step.first ? step.preload_valid : 1'bx;
    preload_state <= step.first ? step.preload : 'x;
    expected.push_back(step);
  endtask

  initial begin
    for (int unsigned a = 0; a < EPOCHS * STATES; a++) rows[a] = '0;
    $readmemh("dv/unit/engine/data/chain_step_rows.hex", rows);
    $readmemh("dv/unit/engine/data/chain_step_steps.hex", steps);
    $readmemh("dv/unit/engine/data/chain_step_count.hex", step_count_file);
    step_count = step_count_file[0];
    if (step_count == 0 || step_count > MAX_STEPS) $fatal(1, "bad step count %0d", step_count);

    // Reset from a random state
    rst_n = 1'b0;
    write_valid = 1'b0;
    load_busy[0] = 1'b0;
    load_busy[1] = 1'b0;
    idle_step();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Epoch 0 first, then epoch 1 while epoch 0 steps
    load_epoch(0);
    fork
      load_epoch(1);
    join_none
    @(posedge clk);

    for (int unsigned s = 0; s < step_count; s++) begin
      repeat (int'(steps[s].gap)) begin
        idle_step();
        @(posedge clk);
      end
      while (steps[s].first && steps[s].epoch && load_busy[1]) begin
        idle_step();
        @(posedge clk);
      end
      drive_step(steps[s]);
      @(posedge clk);
    end
    idle_step();
    repeat (8) @(posedge clk);

    if (checked != step_count || expected.size() != 0) begin
      $error("%0d of %0d steps checked, %0d outstanding", checked, step_count, expected.size());
      errors++;
    end
    $display("steps %0d, continued %0d, with ranges %0d", checked, continued, range_steps);
    if (continued == 0 || range_steps == 0) $fatal(1, "stimulus did not reach its cases");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
