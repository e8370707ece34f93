// Synchronous FIFO on flops with valid/ready on both sides
//
// The array is a ring of flops read combinationally at the read pointer.
// With OUTPUT_REGISTER set, a register that follows the entry at the read
// pointer drives out_data instead, so a unit output fed by the FIFO leaves a
// register, as the port budgets ask, for WIDTH more flops.
// Input ready is a register that is low in reset and equals "not full" after
// it, so no transfer is taken while the FIFO is in reset. A push into a full
// FIFO is not taken even when a pop happens in the same cycle, which keeps
// out_ready off the path to in_ready.
module mgd_fifo #(
    parameter  int unsigned DEPTH           = 4,
    parameter  int unsigned WIDTH           = 32,
    parameter  bit          OUTPUT_REGISTER = 1'b0,
    localparam int unsigned PTR_W           = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W         = $clog2(DEPTH + 1)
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

  // Larger queues must sit on mgd_ram_1r1w, because the RAM wrapper places
  // arrays over 4,096 bits as macros and this one is always flops.
  if (DEPTH * WIDTH > 4096) begin : g_size_check
    $error("mgd_fifo is built on flops and holds at most 4,096 bits");
  end

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic in_ready_q;
  logic push;
  logic pop;

  assign push = in_valid && in_ready_q;
  assign pop  = out_valid && out_ready;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr_q] <= in_data;
    end
  end

  // Pointers and occupancy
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
      count_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_next;
      in_ready_q <= (count_next != FULL);
    end
  end

  // Outputs
  assign in_ready = in_ready_q;
  assign out_valid = (count_q != '0);
  assign count = count_q;

  if (OUTPUT_REGISTER) begin : g_head
    logic [PTR_W-1:0] read_next_ptr;
    logic [WIDTH-1:0] head_q;

    assign read_next_ptr = (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;

    // Next stored entry on a pop, or the input when it becomes the head
    always_ff @(posedge clk) begin
      if (pop && (count_q != COUNT_W'(1))) begin
        head_q <= mem[read_next_ptr];
      end else if (push && (pop || (count_q == '0))) begin
        head_q <= in_data;
      end
    end

    assign out_data = head_q;
  end else begin : g_read
    assign out_data = mem[read_ptr_q];
  end

endmodule
