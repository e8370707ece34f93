// Driver and shadow memory around one mgd_ram_sp or mgd_ram_1r1w
module tb_ram_harness #(
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8
) (
    input  logic        clk,
    input  logic        rst_n,
    input  bit          sweep,
    input  int unsigned read_percent,
    input  int unsigned write_percent,
    input  int unsigned same_percent,
    output int unsigned reads_checked,
    output int unsigned collisions_checked
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic read_en;
  logic [ADDR_W-1:0] read_addr;
  logic [WIDTH-1:0] read_data;
  logic write_en;
  logic [ADDR_W-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] shadow[DEPTH];
  bit known[DEPTH];
  bit pending;
  bit pending_collision;
  logic [WIDTH-1:0] pending_data;
  int unsigned sweep_addr;

  // Device under test; the single port reads or writes, never both
  if (TWO_PORT) begin : g_1r1w
    mgd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .read_en(read_en),
        .read_addr(read_addr),
        .read_data(read_data),
        .write_en(write_en),
        .write_addr(write_addr),
        .write_data(write_data)
    );
  end else begin : g_sp
    logic [ADDR_W-1:0] addr;
    assign addr = write_en ? write_addr : read_addr;
    mgd_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .en(read_en || write_en),
        .we(write_en),
        .addr(addr),
        .wdata(write_data),
        .rdata(read_data)
    );
  end

  initial begin
    for (int i = 0; i < DEPTH; i++) known[i] = 1'b0;
    reads_checked = 0;
    collisions_checked = 0;
    sweep_addr = 0;
  end

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // A read in flight when reset is asserted returns nothing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending = 1'b0;
    end else begin
      // Read data of the access sampled at the previous edge
      if (pending) begin
        if (read_data !== pending_data) begin
          $fatal(1, "%m: read data %h, expected %h", read_data, pending_data);
        end
        reads_checked = reads_checked + 1;
        if (pending_collision) collisions_checked = collisions_checked + 1;
      end
      pending = 1'b0;

      // Access sampled at this edge; a read sees the old data
      if (read_en && known[read_addr]) begin
        pending = 1'b1;
        pending_data = shadow[read_addr];
        pending_collision = write_en && (write_addr == read_addr);
      end
      if (write_en) begin
        shadow[write_addr] = write_data;
        known[write_addr]  = 1'b1;
      end
    end
  end

  // Next access; accesses stop as soon as reset is asserted, as they would
  // from reset flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_en  <= 1'b0;
      write_en <= 1'b0;
    end else if (sweep) begin
      // Write every address in turn, then read every address in turn
      write_en   <= (sweep_addr < DEPTH);
      write_addr <= ADDR_W'(sweep_addr % DEPTH);
      write_data <= WIDTH'({$urandom, $urandom, $urandom});
      read_en    <= (sweep_addr >= DEPTH);
      read_addr  <= ADDR_W'(sweep_addr % DEPTH);
      sweep_addr = (sweep_addr + 1) % (2 * DEPTH);
    end else begin
      logic do_write;
      logic do_read;
      do_write = ($urandom_range(99) < write_percent);
      do_read  = ($urandom_range(99) < read_percent) && (TWO_PORT || !do_write);
      write_en   <= do_write;
      write_addr <= random_addr();
      write_data <= WIDTH'({$urandom, $urandom, $urandom});
      read_en    <= do_read;
      read_addr  <= random_addr();
      if (TWO_PORT && ($urandom_range(99) < same_percent)) begin
        logic [ADDR_W-1:0] addr;
        addr = random_addr();
        write_addr <= addr;
        read_addr  <= addr;
      end
    end
  end

endmodule
