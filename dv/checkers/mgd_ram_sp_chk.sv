// Bound checker of mgd_ram_sp
module mgd_ram_sp_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // Control inputs known
  a_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en));
  a_we_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(we));
  a_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(addr));

  // Address in range
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < DEPTH);

endmodule

bind mgd_ram_sp mgd_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .we(we),
    .addr(addr)
);
