// TriBiCa lookup unit test at three detector geometries
module tb_tribica;

  import mgd_pkg::*;

  localparam int unsigned HARNESSES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  logic [HARNESSES-1:0] done;
  int errors[HARNESSES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Nine address bits, three-word items
  tb_tribica_harness #(
      .ADDR_W  (9),
      .KEY_BITS(32),
      .ITEM_W  (300),
      .TABLE_ID(TABLE_CHUNK),
      .PREFIX  ("dv/unit/tribica/data/a9")
  ) u_a9 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0])
  );

  // Pair detector geometry of the make pnr build
  tb_tribica_harness #(
      .ADDR_W  (11),
      .KEY_BITS(22),
      .ITEM_W  (810),
      .TABLE_ID(TABLE_PAIR),
      .PREFIX  ("dv/unit/tribica/data/a11")
  ) u_a11 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1])
  );

  // Sixteen-slot low nodes, one-word items
  tb_tribica_harness #(
      .ADDR_W  (12),
      .KEY_BITS(27),
      .ITEM_W  (108),
      .TABLE_ID(TABLE_SUFFIX1),
      .PREFIX  ("dv/unit/tribica/data/a12")
  ) u_a12 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    int total;
    wait (&done);
    total = 0;
    for (int h = 0; h < HARNESSES; h++) total += errors[h];
    if (total != 0) $fatal(1, "%0d lookup errors", total);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
