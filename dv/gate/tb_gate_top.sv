// Synthesized make pnr top from unknown register and RAM state through reset
module tb_gate_top;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;

  localparam int unsigned START_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned OPEN_CYCLES = 8194;
  localparam int unsigned OPEN_LIMIT = 10000;
  localparam int unsigned IDLE_CYCLES = 256;
  localparam int unsigned CONTROLS = 21;

  logic clk;
  logic rst_n;
  logic [63:0] time_ns;
  logic irq;

  logic [DATA_W-1:0] ingress_tdata;
  logic [BEAT_BYTES-1:0] ingress_tkeep;
  logic ingress_tlast;
  logic [2:0] ingress_tuser;
  logic ingress_tvalid;
  logic ingress_tready;

  logic [DATA_W-1:0] egress_tdata;
  logic [BEAT_BYTES-1:0] egress_tkeep;
  logic egress_tlast;
  logic [3:0] egress_tuser;
  logic egress_tvalid;
  logic egress_tready;

  logic [DRAM_ID_W-1:0] dram_awid;
  logic [DRAM_ADDR_W-1:0] dram_awaddr;
  logic [7:0] dram_awlen;
  logic [2:0] dram_awsize;
  logic [1:0] dram_awburst;
  logic dram_awvalid;
  logic dram_awready;
  logic [DRAM_DATA_W-1:0] dram_wdata;
  logic [DRAM_DATA_W/8-1:0] dram_wstrb;
  logic dram_wlast;
  logic dram_wvalid;
  logic dram_wready;
  logic [DRAM_ID_W-1:0] dram_bid;
  logic [1:0] dram_bresp;
  logic dram_bvalid;
  logic dram_bready;
  logic [DRAM_ID_W-1:0] dram_arid;
  logic [DRAM_ADDR_W-1:0] dram_araddr;
  logic [7:0] dram_arlen;
  logic [2:0] dram_arsize;
  logic [1:0] dram_arburst;
  logic dram_arvalid;
  logic dram_arready;
  logic [DRAM_ID_W-1:0] dram_rid;
  logic [DRAM_DATA_W-1:0] dram_rdata;
  logic [1:0] dram_rresp;
  logic dram_rlast;
  logic dram_rvalid;
  logic dram_rready;

  logic [HOST_ID_W-1:0] host_awid;
  logic [HOST_ADDR_W-1:0] host_awaddr;
  logic [7:0] host_awlen;
  logic [2:0] host_awsize;
  logic [1:0] host_awburst;
  logic host_awvalid;
  logic host_awready;
  logic [HOST_DATA_W-1:0] host_wdata;
  logic [HOST_DATA_W/8-1:0] host_wstrb;
  logic host_wlast;
  logic host_wvalid;
  logic host_wready;
  logic [HOST_ID_W-1:0] host_bid;
  logic [1:0] host_bresp;
  logic host_bvalid;
  logic host_bready;
  logic [HOST_ID_W-1:0] host_arid;
  logic [HOST_ADDR_W-1:0] host_araddr;
  logic [7:0] host_arlen;
  logic [2:0] host_arsize;
  logic [1:0] host_arburst;
  logic host_arvalid;
  logic host_arready;
  logic [HOST_ID_W-1:0] host_rid;
  logic [HOST_DATA_W-1:0] host_rdata;
  logic [1:0] host_rresp;
  logic host_rlast;
  logic host_rvalid;
  logic host_rready;

  logic [CSR_ADDR_W-1:0] csr_awaddr;
  logic csr_awvalid;
  logic csr_awready;
  logic [CSR_DATA_W-1:0] csr_wdata;
  logic [CSR_DATA_W/8-1:0] csr_wstrb;
  logic csr_wvalid;
  logic csr_wready;
  logic [1:0] csr_bresp;
  logic csr_bvalid;
  logic csr_bready;
  logic [CSR_ADDR_W-1:0] csr_araddr;
  logic csr_arvalid;
  logic csr_arready;
  logic [CSR_DATA_W-1:0] csr_rdata;
  logic [1:0] csr_rresp;
  logic csr_rvalid;
  logic csr_rready;

  int errors;
  int cycle;
  int opened;

  mgd_top dut (.*);

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  always @(posedge clk) time_ns <= time_ns + 64'd3;

  // Handshakes that the reset holds low
  function automatic logic [16:0] handshakes();
    return {
      ingress_tready,
      egress_tvalid,
      dram_awvalid,
      dram_wvalid,
      dram_bready,
      dram_arvalid,
      dram_rready,
      host_awvalid,
      host_wvalid,
      host_bready,
      host_arvalid,
      host_rready,
      csr_awready,
      csr_wready,
      csr_bvalid,
      csr_arready,
      csr_rvalid
    };
  endfunction

  // Control outputs: the handshakes, the ends of bursts and frames, and the interrupt
  function automatic logic [CONTROLS-1:0] control_outputs();
    return {handshakes(), egress_tlast, dram_wlast, host_wlast, irq};
  endfunction

  localparam string CONTROL_NAMES[CONTROLS] = '{
      "ingress_tready",
      "egress_tvalid",
      "dram_awvalid",
      "dram_wvalid",
      "dram_bready",
      "dram_arvalid",
      "dram_rready",
      "host_awvalid",
      "host_wvalid",
      "host_bready",
      "host_arvalid",
      "host_rready",
      "csr_awready",
      "csr_wready",
      "csr_bvalid",
      "csr_arready",
      "csr_rvalid",
      "egress_tlast",
      "dram_wlast",
      "host_wlast",
      "irq"
  };

  // First and last unknown cycle of each output, for the summary
  int unknown_first[CONTROLS];
  int unknown_last[CONTROLS];
  string unknown_phase[CONTROLS];
  string unknown_last_phase[CONTROLS];

  function automatic void check_known(string when);
    logic [CONTROLS-1:0] outputs = control_outputs();
    if (!$isunknown(outputs)) return;
    errors++;
    for (int index = 0; index < CONTROLS; index++) begin
      if (!$isunknown(outputs[CONTROLS-1-index])) continue;
      if (unknown_first[index] < 0) begin
        unknown_first[index] = cycle;
        unknown_phase[index] = when;
      end
      unknown_last[index] = cycle;
      unknown_last_phase[index] = when;
    end
  endfunction

  function automatic void report_unknown();
    for (int index = 0; index < CONTROLS; index++)
    if (unknown_first[index] >= 0)
      $display("ERROR: %s unknown from cycle %0d %s to cycle %0d %s", CONTROL_NAMES[index],
               unknown_first[index], unknown_phase[index], unknown_last[index],
               unknown_last_phase[index]);
  endfunction

  // At most this many lines of each kind of error, before the summary
  localparam int unsigned SHOWN_ERRORS = 5;
  int closed_errors;
  int tlast_errors;

  function automatic void check_closed(string when);
    if (handshakes() !== '0 || egress_tlast !== 1'b0) begin
      if (closed_errors < SHOWN_ERRORS)
        $display("ERROR: a ready, valid or tlast output is not low %s, cycle %0d: %b", when, cycle,
                 control_outputs());
      closed_errors++;
      errors++;
    end
  endfunction

  function automatic void check_tlast();
    if (egress_tvalid === 1'b0 && egress_tlast !== 1'b0) begin
      if (tlast_errors < SHOWN_ERRORS)
        $display("ERROR: egress_tlast is %b with egress_tvalid low, cycle %0d", egress_tlast, cycle);
      tlast_errors++;
      errors++;
    end
  endfunction

  // Every input that carries a handshake is idle and known. Payloads stay
  // unknown, so no control output may depend on one.
  initial begin
    errors = 0;
    closed_errors = 0;
    tlast_errors = 0;
    opened = -1;
    foreach (unknown_first[index]) unknown_first[index] = -1;
    rst_n = 1'b1;
    time_ns = 64'd1000;

    ingress_tdata = 'x;
    ingress_tkeep = 'x;
    ingress_tlast = 1'bx;
    ingress_tuser = 'x;
    ingress_tvalid = 1'b0;
    egress_tready = 1'b1;

    dram_awready = 1'b1;
    dram_wready = 1'b1;
    dram_bid = 'x;
    dram_bresp = 'x;
    dram_bvalid = 1'b0;
    dram_arready = 1'b1;
    dram_rid = 'x;
    dram_rdata = 'x;
    dram_rresp = 'x;
    dram_rlast = 1'bx;
    dram_rvalid = 1'b0;

    host_awready = 1'b1;
    host_wready = 1'b1;
    host_bid = 'x;
    host_bresp = 'x;
    host_bvalid = 1'b0;
    host_arready = 1'b1;
    host_rid = 'x;
    host_rdata = 'x;
    host_rresp = 'x;
    host_rlast = 1'bx;
    host_rvalid = 1'b0;

    csr_awaddr = 'x;
    csr_awvalid = 1'b0;
    csr_wdata = 'x;
    csr_wstrb = 'x;
    csr_wvalid = 1'b0;
    csr_bready = 1'b1;
    csr_araddr = 'x;
    csr_arvalid = 1'b0;
    csr_rready = 1'b1;

    // Start from x
    // With rst_n high the registers keep their start values, so a start
    // that is not unknown shows here as known control outputs.
    repeat (START_CYCLES) @(posedge clk);
    @(negedge clk);
    $display("control outputs before reset: %b", control_outputs());
    if (!$isunknown(control_outputs())) begin
      $display("ERROR: every control output is known before reset, so the run did not start from x");
      errors++;
    end

    // Reset
    // The outputs are sampled from the first falling edge after a rising
    // one in reset, so a synchronous clear has had its edge.
    rst_n = 1'b0;
    cycle = 0;
    @(posedge clk);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_known("in reset");
      check_closed("in reset");
      cycle++;
    end
    $display("control outputs in reset: %b", control_outputs());

    // Release and the clears
    // The cycle count starts at the first rising edge that sees rst_n high.
    #100 rst_n = 1'b1;
    cycle = 0;
    while (opened < 0 && cycle < OPEN_LIMIT) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_known("after reset");
      check_tlast();
      if (cycle <= SETTLE_CYCLES) check_closed("while the reset settles");
      if (ingress_tready === 1'b1) opened = cycle;
    end
    if (opened < 0) begin
      $display("ERROR: ingress_tready not high %0d cycles after reset", OPEN_LIMIT);
      errors++;
    end else begin
      $display("ingress_tready high %0d cycles after reset", opened);
      if (opened != OPEN_CYCLES) begin
        $display("ERROR: ingress_tready rose %0d cycles after reset, the clears take %0d", opened,
                 OPEN_CYCLES);
        errors++;
      end
    end

    // Open and idle
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_known("with ingress open");
      check_tlast();
    end
    $display("control outputs with ingress open: %b", control_outputs());

    if (errors != 0) begin
      report_unknown();
      $error("%0d errors", errors);
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
