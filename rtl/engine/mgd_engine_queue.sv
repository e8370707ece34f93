// Queue on a two-port RAM with a four-entry flop queue in front of the
// output, for one push and one pop a cycle. The output queue keeps its head
// in a register of its own, so out_data leaves a register and not the read
// pointer's select.
//
// An entry that finds the RAM empty and no read on its way goes straight to
// the output queue, so an idle queue adds no cycle. Otherwise it waits in the
// RAM and is read as soon as the output queue has room for it counting reads
// already issued. That room is taken from registers only, so out_ready never
// reaches the RAM read. Input ready is registered and low in reset.
module mgd_engine_queue #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Pointers wrap by overflow
  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("mgd_engine_queue needs a power-of-two depth");
  end

  logic push;
  logic pop;
  logic bypass;
  logic stage;
  logic read_issue;
  logic read_pending_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic in_ready_q;
  logic [WIDTH-1:0] read_data;
  logic [WIDTH-1:0] out_in_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the output queue is filled by credit
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_COUNT_W-1:0] out_count;

  assign push = in_valid && in_ready_q;
  assign pop = out_valid && out_ready;
  assign bypass = (stored_q == '0) && !read_pending_q && (out_count != OUT_COUNT_W'(OUT_DEPTH));
  assign stage = push && !bypass;
  assign read_issue = (stored_q != '0) && ((32'(out_count) + 32'(read_pending_q)) < OUT_DEPTH);

  // Storage
  mgd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (read_issue),
      .read_addr (read_ptr_q),
      .read_data (read_data),
      .write_en  (stage),
      .write_addr(write_ptr_q),
      .write_data(in_data)
  );

  // Occupancy, the RAM's and the whole queue's
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      count_q <= '0;
      read_pending_q <= 1'b0;
      in_ready_q <= 1'b0;
    end else begin
      if (stage) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + COUNT_W'(stage) - COUNT_W'(read_issue);
      count_q <= count_next;
      read_pending_q <= read_issue;
      in_ready_q <= (count_next != COUNT_W'(DEPTH));
    end
  end

  // Output queue
  assign out_in_data = read_pending_q ? read_data : in_data;

  mgd_fifo #(
      .DEPTH          (OUT_DEPTH),
      .WIDTH          (WIDTH),
      .OUTPUT_REGISTER(1'b1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q || (push && bypass)),
      .in_ready (out_in_ready),
      .in_data  (out_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign in_ready = in_ready_q;
  assign count = count_q;

endmodule
