// Bound checker of mgd_ram_1r1w
module mgd_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              read_en,
    input logic [ADDR_W-1:0] read_addr,
    input logic              write_en,
    input logic [ADDR_W-1:0] write_addr
);

  // Control inputs known
  a_read_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(read_en));
  a_write_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(write_en));
  a_read_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> !$isunknown(read_addr));
  a_write_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> !$isunknown(write_addr));

  // Addresses in range
  a_read_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> 32'(read_addr) < DEPTH);
  a_write_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> 32'(write_addr) < DEPTH);

endmodule

bind mgd_ram_1r1w mgd_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk(clk),
    .rst_n(rst_n),
    .read_en(read_en),
    .read_addr(read_addr),
    .write_en(write_en),
    .write_addr(write_addr)
);
