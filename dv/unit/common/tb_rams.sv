// Unit testbench of mgd_ram_sp and mgd_ram_1r1w
module tb_rams;

  localparam int unsigned CASES = 5;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RATES[4] = '{0, 30, 70, 100};

  logic clk;
  logic rst_n;
  bit sweep;
  int unsigned read_percent;
  int unsigned write_percent;
  int unsigned same_percent;
  int unsigned reads_checked[CASES];
  int unsigned collisions_checked[CASES];
  int unsigned cycles;
  int unsigned seed;
  string mode;

  // Cases
  tb_ram_harness #(
      .DEPTH(16),
      .WIDTH(8)
  ) h0 (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep),
      .read_percent(read_percent),
      .write_percent(write_percent),
      .same_percent(same_percent),
      .reads_checked(reads_checked[0]),
      .collisions_checked(collisions_checked[0])
  );
  tb_ram_harness #(
      .DEPTH(100),
      .WIDTH(36)
  ) h1 (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep),
      .read_percent(read_percent),
      .write_percent(write_percent),
      .same_percent(same_percent),
      .reads_checked(reads_checked[1]),
      .collisions_checked(collisions_checked[1])
  );
  tb_ram_harness #(
      .DEPTH(512),
      .WIDTH(72)
  ) h2 (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep),
      .read_percent(read_percent),
      .write_percent(write_percent),
      .same_percent(same_percent),
      .reads_checked(reads_checked[2]),
      .collisions_checked(collisions_checked[2])
  );
  tb_ram_harness #(
      .TWO_PORT(1'b1),
      .DEPTH(16),
      .WIDTH(8)
  ) h3 (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep),
      .read_percent(read_percent),
      .write_percent(write_percent),
      .same_percent(same_percent),
      .reads_checked(reads_checked[3]),
      .collisions_checked(collisions_checked[3])
  );
  tb_ram_harness #(
      .TWO_PORT(1'b1),
      .DEPTH(48),
      .WIDTH(20)
  ) h4 (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep),
      .read_percent(read_percent),
      .write_percent(write_percent),
      .same_percent(same_percent),
      .reads_checked(reads_checked[4]),
      .collisions_checked(collisions_checked[4])
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  task automatic run(input int unsigned reads, input int unsigned writes, input int unsigned same,
                     input int unsigned count);
    sweep = 1'b0;
    read_percent = reads;
    write_percent = writes;
    same_percent = same;
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_pulse(input int unsigned hold_cycles);
    #2 rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #3 rst_n = 1'b1;
  endtask

  task automatic expect_reads(input string what, input int unsigned least);
    for (int i = 0; i < CASES; i++) begin
      if (reads_checked[i] < least) begin
        $fatal(1, "%s: case %0d checked %0d reads, expected at least %0d", what, i,
               reads_checked[i], least);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    void'($urandom(seed));
    cycles = 0;
    sweep = 1'b0;
    read_percent = 0;
    write_percent = 0;
    same_percent = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #3 rst_n = 1'b1;

    if (mode == "directed") begin
      // Fill and read back every address, twice
      sweep = 1'b1;
      repeat (4 * 512 + 4) @(posedge clk);
      expect_reads("sweep", 16);

      // Contents survive a reset
      run(0, 0, 0, 4);
      reset_pulse(3);
      run(100, 0, 0, 400);
      expect_reads("reads after reset", 400);

      // Reads and writes of one address in the same cycle
      run(100, 100, 100, 300);
      for (int i = 3; i < CASES; i++) begin
        if (collisions_checked[i] < 100) begin
          $fatal(1, "case %0d checked %0d same-address accesses", i, collisions_checked[i]);
        end
      end
    end else if (mode == "random") begin
      for (int segment = 0; segment < 40; segment++) begin
        if ($urandom_range(5) == 0) begin
          reset_pulse($urandom_range(3, 1));
        end
        run(RATES[$urandom_range(3)], RATES[$urandom_range(3)], $urandom_range(60), $urandom_range(
            300, 20));
      end
      expect_reads("random", 1000);
    end else begin
      $fatal(1, "unknown mode %s", mode);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
