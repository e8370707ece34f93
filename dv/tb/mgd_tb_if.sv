// Bus interfaces of the top-level testbench

interface mgd_axis_if #(
    parameter int unsigned DATA_W = 512,
    parameter int unsigned USER_W = 3
) (
    input logic clk
);
  logic [  DATA_W-1:0] tdata;
  logic [DATA_W/8-1:0] tkeep;
  logic                tlast;
  logic [  USER_W-1:0] tuser;
  logic                tvalid;
  logic                tready;
endinterface

interface mgd_axi_if #(
    parameter int unsigned DATA_W = 256,
    parameter int unsigned ADDR_W = 40,
    parameter int unsigned ID_W   = 5
) (
    input logic clk
);
  logic [    ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic                wvalid;
  logic                wready;
  logic [    ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [    ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arvalid;
  logic                arready;
  logic [    ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready;
endinterface

interface mgd_axil_if #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 32
) (
    input logic clk
);
  logic [  ADDR_W-1:0] awaddr;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wvalid;
  logic                wready;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [  ADDR_W-1:0] araddr;
  logic                arvalid;
  logic                arready;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rvalid;
  logic                rready;
endinterface
