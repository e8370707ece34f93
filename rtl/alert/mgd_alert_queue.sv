// Alert record queue on a two-port RAM, with the head record in a register
//
// Records are written into the RAM as they come and read back one at a time
// into the head register, which the writer holds for the whole record. A
// read is issued when the head is empty or being popped, so the next record
// is in the head two cycles after a pop. Input ready is registered and low
// in reset.
module mgd_alert_queue #(
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // Pointers wrap by overflow
  if ((1 << PTR_W) != DEPTH) begin : g_depth_check
    $error("mgd_alert_queue needs a power-of-two depth");
  end

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] stored_next;
  logic in_ready_q;
  logic read_pending_q;
  logic head_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] read_data;
  logic push;
  logic pop;
  logic read_issue;

  assign push = in_valid && in_ready_q;
  assign pop = head_valid_q && out_ready;
  assign read_issue = (stored_q != '0) && !read_pending_q && (!head_valid_q || pop);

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
      .write_en  (push),
      .write_addr(write_ptr_q),
      .write_data(in_data)
  );

  // Pointers and occupancy of the RAM
  always_comb begin
    stored_next = stored_q;
    if (push && !read_issue) begin
      stored_next = stored_q + 1'b1;
    end else if (read_issue && !push) begin
      stored_next = stored_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q   <= stored_next;
      in_ready_q <= (stored_next != COUNT_W'(DEPTH));
    end
  end

  // Head record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      head_valid_q   <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (read_pending_q) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      head_q <= read_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = head_valid_q;
  assign out_data  = head_q;

endmodule
