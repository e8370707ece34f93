// Egress job queue of the release scheduler
//
// Released packets wait here in release order while egress is held off. The
// queue sits in a RAM with one entry per buffer cell, so it never fills
// before the packet buffer does, and a small queue on flops in front of the
// output hides the RAM's read cycle.
module mgd_egress_queue #(
    parameter  int unsigned DEPTH   = 64,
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

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic [ADDR_W-1:0] write_ptr_q;
  logic [ADDR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic in_ready_q;
  logic push;
  logic fetch;
  logic fetch_q;
  logic [WIDTH-1:0] fetch_data;
  logic [OUT_COUNT_W-1:0] out_count;
  /* verilator lint_off UNUSEDSIGNAL */  // a fetch is issued only with room, by count
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push = in_valid && in_ready_q;
  assign in_ready = in_ready_q;

  // A fetch leaves room for itself and for the one still on its way, and
  // reads only entries written in an earlier cycle.
  assign fetch = (stored_q != '0)
      && ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(fetch_q)
          < (OUT_COUNT_W + 1)'(OUT_DEPTH));

  mgd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (fetch),
      .read_addr (read_ptr_q),
      .read_data (fetch_data),
      .write_en  (push),
      .write_addr(write_ptr_q),
      .write_data(in_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      fetch_q <= 1'b0;
      in_ready_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (fetch) begin
        read_ptr_q <= (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + COUNT_W'(push) - COUNT_W'(fetch);
      fetch_q <= fetch;
      in_ready_q <= (32'(stored_q) + 32'(push) - 32'(fetch)) < DEPTH;
    end
  end

  // Output side
  mgd_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(WIDTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_q),
      .in_ready (out_in_ready),
      .in_data  (fetch_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  // Everything held, for the release scheduler's credit
  assign count = stored_q + COUNT_W'(out_count) + COUNT_W'(fetch_q);

endmodule
