// Routed reset synchronizer from unknown register state through reset
module tb_gate_reset_sync;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;
  localparam int unsigned STAGES = 2;

  logic clk;
  logic rst_n;
  logic sync_rst_n;
  int   errors;
  int   released_cycles;

  mgd_reset_sync dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control output: the synchronized reset itself
  function automatic logic [0:0] control_outputs();
    return sync_rst_n;
  endfunction

  // Low in reset and until STAGES clock edges after its release, high from
  // then on
  initial begin
    @(posedge clk);
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        released_cycles = 0;
        if (sync_rst_n !== 1'b0) begin
          $display("ERROR: sync_rst_n is %b in reset", sync_rst_n);
          errors++;
        end
      end else begin
        released_cycles++;
        if (sync_rst_n !== (released_cycles > STAGES)) begin
          $display("ERROR: sync_rst_n is %b %0d cycles after release", sync_rst_n, released_cycles);
          errors++;
        end
      end
    end
  end

  initial begin
    errors = 0;
    released_cycles = 0;
    rst_n = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
