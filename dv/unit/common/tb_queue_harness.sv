// Driver, sink and scoreboard around one mgd_fifo or mgd_skid
module tb_queue_harness #(
    parameter bit SKID = 1'b0,
    parameter bit OUTPUT_REGISTER = 1'b0,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned in_percent,
    input  int unsigned out_percent,
    output int unsigned transfers,
    output int unsigned held
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic [WIDTH-1:0] expected[$];
  int unsigned edges_since_reset;

  // Device under test
  if (SKID) begin : g_skid
    mgd_skid #(
        .WIDTH(WIDTH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data)
    );
    assign count = COUNT_W'(expected.size());
  end else begin : g_fifo
    mgd_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .OUTPUT_REGISTER(OUTPUT_REGISTER)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_ready(in_ready),
        .in_data(in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data(out_data),
        .count(count)
    );
  end

  assign held = expected.size();

  // Reset in mid-traffic drops whatever the queue held
  always @(negedge rst_n) begin
    expected.delete();
    edges_since_reset = 0;
    transfers = 0;
    #1;
    if (in_ready || out_valid || count != '0) begin
      $fatal(1, "%m: queue open or not empty right after reset assertion");
    end
  end

  // Check, then drive the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready || out_valid) begin
        $fatal(1, "%m: handshake open in reset");
      end
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
      expected.delete();
      edges_since_reset = 0;
      transfers = 0;
    end else begin
      if (32'(count) != expected.size()) begin
        $fatal(1, "%m: count %0d, expected %0d", count, expected.size());
      end
      if (out_valid != (expected.size() != 0)) begin
        $fatal(1, "%m: out_valid %0b with %0d entries", out_valid, expected.size());
      end
      if (edges_since_reset > 0 && in_ready != (expected.size() < DEPTH)) begin
        $fatal(1, "%m: in_ready %0b with %0d entries", in_ready, expected.size());
      end

      if (out_valid && out_ready) begin
        if (out_data !== expected[0]) begin
          $fatal(1, "%m: out_data %h, expected %h", out_data, expected[0]);
        end
        void'(expected.pop_front());
        transfers = transfers + 1;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end

      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < in_percent);
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= ($urandom_range(99) < out_percent);
      edges_since_reset = edges_since_reset + 1;
    end
  end

endmodule
