// Unit testbench of mgd_reset_sync
module tb_reset_sync;

  localparam int unsigned CASES = 3;
  localparam int unsigned STAGES[CASES] = '{2, 3, 5};
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk;
  logic rst_n;
  logic [CASES-1:0] sync_rst_n;
  bit checking;
  int unsigned high_edges;
  int unsigned releases;
  int unsigned cycles;
  int unsigned seed;
  string mode;

  for (genvar i = 0; i < CASES; i++) begin : g_case
    mgd_reset_sync #(
        .STAGES(STAGES[i])
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .sync_rst_n(sync_rst_n[i])
    );
  end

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

  // Assertion is asynchronous
  always @(negedge rst_n) begin
    high_edges = 0;
    #1;
    if (sync_rst_n != '0) begin
      $fatal(1, "output reset not asserted 1 unit after the input: %b", sync_rst_n);
    end
  end

  // Release comes exactly STAGES rising edges after the input rises. The
  // input never changes on a clock edge, so the count is free of races.
  always @(posedge clk) begin
    if (rst_n) begin
      high_edges = high_edges + 1;
    end
  end

  always @(negedge clk) begin
    if (checking)
      for (int i = 0; i < CASES; i++) begin
        if (sync_rst_n[i] != (rst_n && high_edges >= STAGES[i])) begin
          $fatal(1, "case %0d: output %0b after %0d edges", i, sync_rst_n[i], high_edges);
        end
        if (rst_n && high_edges == STAGES[i]) releases = releases + 1;
      end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    void'($urandom(seed));
    cycles = 0;
    releases = 0;
    high_edges = 0;
    checking = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #1 checking = 1'b1;
    repeat (3) @(posedge clk);

    if (mode == "directed") begin
      // Release, and a second assertion well after release
      #3 rst_n = 1'b1;
      repeat (8) @(posedge clk);
      #4 rst_n = 1'b0;
      repeat (2) @(posedge clk);

      // Pulse shorter than a clock period
      #2 rst_n = 1'b1;
      @(posedge clk);
      #3 rst_n = 1'b0;
      #4 rst_n = 1'b1;

      // Assertion in the middle of a release
      repeat (2) @(posedge clk);
      #1 rst_n = 1'b0;
      #6 rst_n = 1'b1;
      repeat (8) @(posedge clk);
      if (releases < 2 * CASES) begin
        $fatal(1, "only %0d releases seen", releases);
      end
    end else if (mode == "random") begin
      for (int i = 0; i < 200; i++) begin
        repeat ($urandom_range(80, 1)) #1;
        if ($time % 5 == 0) #1;
        rst_n = !rst_n;
      end
      #1 rst_n = 1'b1;
      repeat (8) @(posedge clk);
      if (releases < 20) begin
        $fatal(1, "only %0d releases seen", releases);
      end
    end else begin
      $fatal(1, "unknown mode %s", mode);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
