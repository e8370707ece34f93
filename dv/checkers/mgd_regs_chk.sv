// AXI4-Lite slave rules of the register block
module mgd_regs_chk
  import mgd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  csr_awvalid,
    input logic                  csr_awready,
    input logic                  csr_wvalid,
    input logic                  csr_wready,
    input logic                  csr_bvalid,
    input logic                  csr_bready,
    input logic                  csr_arvalid,
    input logic                  csr_arready,
    input logic                  csr_rvalid,
    input logic                  csr_rready,
    input logic [CSR_DATA_W-1:0] csr_rdata
);

  // Responses hold until taken
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) csr_bvalid && !csr_bready |=> csr_bvalid);
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_rvalid && !csr_rready |=> csr_rvalid && $stable(
      csr_rdata
  ));

  // One access at a time, a write ahead of a read
  a_no_accept_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (csr_bvalid || csr_rvalid) |-> !csr_awready && !csr_arready);
  a_write_channels_together :
  assert property (@(posedge clk) disable iff (!rst_n) csr_awready == csr_wready);
  // Ready comes from a register, one cycle after the request was seen
  a_write_ready_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) csr_awready |-> $past(
      csr_awvalid && csr_wvalid
  ));
  a_read_ready_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) csr_arready |-> $past(csr_arvalid));
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (csr_awready || csr_arready) |=> !csr_awready && !csr_arready);
  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) csr_arready |-> $past(
      !(csr_awvalid && csr_wvalid)
  ));
  a_single_response :
  assert property (@(posedge clk) disable iff (!rst_n) !(csr_bvalid && csr_rvalid));

  // Nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !csr_awready && !csr_arready && !csr_bvalid && !csr_rvalid);

  // Test plan cover points
  c_read_beside_write :
  cover property (@(posedge clk) disable iff (!rst_n) csr_arvalid && csr_awvalid && csr_wvalid);

endmodule

bind mgd_regs mgd_regs_chk u_mgd_regs_chk (.*);
