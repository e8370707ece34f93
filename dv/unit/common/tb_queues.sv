// Unit testbench of mgd_fifo, with and without its output register, and mgd_skid
module tb_queues;

  localparam int unsigned CASES = 10;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk;
  logic rst_n;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned transfers[CASES];
  int unsigned held[CASES];
  int unsigned depth[CASES];
  int unsigned cycles;
  int unsigned seed;
  string mode;

  // Cases
  tb_queue_harness #(
      .DEPTH(1),
      .WIDTH(8)
  ) h0 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[0]),
      .held(held[0])
  );
  tb_queue_harness #(
      .DEPTH(2),
      .WIDTH(16)
  ) h1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[1]),
      .held(held[1])
  );
  tb_queue_harness #(
      .DEPTH(3),
      .WIDTH(5)
  ) h2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[2]),
      .held(held[2])
  );
  tb_queue_harness #(
      .DEPTH(8),
      .WIDTH(32)
  ) h3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[3]),
      .held(held[3])
  );
  tb_queue_harness #(
      .DEPTH(64),
      .WIDTH(64)
  ) h4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[4]),
      .held(held[4])
  );
  tb_queue_harness #(
      .SKID (1'b1),
      .DEPTH(2),
      .WIDTH(8)
  ) h5 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[5]),
      .held(held[5])
  );
  tb_queue_harness #(
      .SKID (1'b1),
      .DEPTH(2),
      .WIDTH(70)
  ) h6 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[6]),
      .held(held[6])
  );

  tb_queue_harness #(
      .OUTPUT_REGISTER(1'b1),
      .DEPTH(1),
      .WIDTH(8)
  ) h7 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[7]),
      .held(held[7])
  );
  tb_queue_harness #(
      .OUTPUT_REGISTER(1'b1),
      .DEPTH(3),
      .WIDTH(5)
  ) h8 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[8]),
      .held(held[8])
  );
  tb_queue_harness #(
      .OUTPUT_REGISTER(1'b1),
      .DEPTH(8),
      .WIDTH(32)
  ) h9 (
      .clk(clk),
      .rst_n(rst_n),
      .in_percent(in_percent),
      .out_percent(out_percent),
      .transfers(transfers[9]),
      .held(held[9])
  );

  assign depth = '{1, 2, 3, 8, 64, 2, 2, 1, 3, 8};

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

  task automatic run(input int unsigned in_rate, input int unsigned out_rate,
                     input int unsigned count);
    in_percent  = in_rate;
    out_percent = out_rate;
    repeat (count) @(posedge clk);
  endtask

  // Reset is asserted and released away from the clock edge
  task automatic reset_pulse(input int unsigned hold_cycles);
    #2 rst_n = 1'b0;
    repeat (hold_cycles) @(posedge clk);
    #3 rst_n = 1'b1;
  endtask

  task automatic expect_all(input string what, input int unsigned value[CASES],
                            input int unsigned low[CASES], input int unsigned high[CASES]);
    for (int i = 0; i < CASES; i++) begin
      if (value[i] < low[i] || value[i] > high[i]) begin
        $fatal(1, "%s of case %0d is %0d, expected %0d to %0d", what, i, value[i], low[i], high[i]);
      end
    end
  endtask

  task automatic directed();
    int unsigned start[CASES];
    int unsigned moved[CASES];
    int unsigned low  [CASES];
    int unsigned high [CASES];

    // Fill with the output stalled
    run(100, 0, 80);
    expect_all("fill level", held, depth, depth);

    // Stream at full rate; depth 1 moves one entry every other cycle
    start = transfers;
    run(100, 100, 100);
    foreach (moved[i]) begin
      moved[i] = transfers[i] - start[i];
      low[i]   = (depth[i] == 1) ? 48 : 98;
      high[i]  = 100;
    end
    expect_all("streaming transfers", moved, low, high);

    // Drain
    run(0, 100, 80);
    low  = '{default: 0};
    high = '{default: 0};
    expect_all("drained level", held, low, high);

    // Reset while full and stalled, then offer data in the first cycle out of reset
    run(100, 0, 80);
    in_percent = 100;
    reset_pulse(3);
    run(100, 100, 20);
    low  = '{default: 1};
    high = '{default: 20};
    expect_all("transfers after reset", transfers, low, high);

    // Reset while streaming
    run(100, 100, 7);
    reset_pulse(1);
    run(50, 50, 400);
    run(0, 100, 80);
    low  = '{default: 0};
    high = '{default: 0};
    expect_all("drained level", held, low, high);
  endtask

  task automatic random_traffic();
    int unsigned rates[5] = '{0, 10, 50, 90, 100};
    int unsigned low[CASES] = '{default: 0};
    int unsigned high[CASES] = '{default: 0};
    for (int segment = 0; segment < 60; segment++) begin
      int unsigned length;
      length = $urandom_range(200, 10);
      if ($urandom_range(7) == 0) begin
        run(rates[$urandom_range(4)], rates[$urandom_range(4)], $urandom_range(length));
        reset_pulse($urandom_range(4, 1));
      end
      run(rates[$urandom_range(4)], rates[$urandom_range(4)], length);
    end
    run(0, 100, 80);
    expect_all("drained level", held, low, high);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    void'($urandom(seed));
    cycles = 0;
    in_percent = 0;
    out_percent = 0;
    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #3 rst_n = 1'b1;

    if (mode == "directed") begin
      directed();
    end else if (mode == "random") begin
      random_traffic();
    end else begin
      $fatal(1, "unknown mode %s", mode);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
