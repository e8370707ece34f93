// Clock, reset, cycle count, watchdog and frame contents of the unit testbenches
//
// Included in the module body after WATCHDOG_CYCLES is declared. The reset
// falls before the first clock edge, so every flop starts from its random
// initial value and is cleared by the asynchronous reset, as at the top level.

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;

  initial #1 rst_n = 1'b0;

  initial begin
    #2;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  // Reset release and reset in mid-traffic, on the inactive clock edge
  task automatic harness_release_reset(int unsigned hold_cycles);
    repeat (hold_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic harness_assert_reset();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  // Frame contents: byte offset of frame number, mixed
  function automatic logic [7:0] frame_byte(int unsigned number, int unsigned offset);
    logic [31:0] h;
    h = (number << 14) ^ offset;
    h = h * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    return h[31:24];
  endfunction

  function automatic logic [mgd_pkg::DATA_W-1:0] beat_data(int unsigned number, int unsigned beat);
    logic [mgd_pkg::DATA_W-1:0] data;
    for (int unsigned b = 0; b < mgd_pkg::BEAT_BYTES; b++) begin
      data[8*b+:8] = frame_byte(number, beat * mgd_pkg::BEAT_BYTES + b);
    end
    return data;
  endfunction

  function automatic int unsigned frame_beats(int unsigned len);
    return (len + mgd_pkg::BEAT_BYTES - 1) / mgd_pkg::BEAT_BYTES;
  endfunction

  function automatic logic [mgd_pkg::BEAT_BYTES-1:0] beat_keep(int unsigned len, int unsigned beat);
    if (beat == frame_beats(len) - 1 && len % mgd_pkg::BEAT_BYTES != 0) begin
      return ~({mgd_pkg::BEAT_BYTES{1'b1}} << (len % mgd_pkg::BEAT_BYTES));
    end
    return '1;
  endfunction
