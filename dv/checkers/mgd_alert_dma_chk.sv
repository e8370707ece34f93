// Verdict input and record queue rules of the alert DMA
module mgd_alert_dma_chk
  import mgd_pkg::*;
#(
    parameter int unsigned SOURCES = SLICES
) (
    input logic               clk,
    input logic               rst_n,
    input logic [SOURCES-1:0] verdict_valid,
    input logic               record_valid,
    input logic               queue_ready,
    input logic               count_queue_drop,
    input logic               count_written,
    input logic               count_ring_drop,
    input logic               irq_dropped
);

  // Release takes one verdict a cycle
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(verdict_valid));

  // A record that finds the queue full is counted, never waits
  a_queue_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_valid && !queue_ready |=> count_queue_drop);
  a_queue_drop_needs_full :
  assert property (@(posedge clk) disable iff (!rst_n) count_queue_drop |-> $past(
      record_valid && !queue_ready
  ));

  // Every drop raises the drop interrupt event
  a_drop_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) count_queue_drop |-> irq_dropped);
  a_ring_drop_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) count_ring_drop |=> irq_dropped);

  // Pulses stay low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
    !count_written && !count_ring_drop && !count_queue_drop && !irq_dropped);

  // Test plan cover points
  c_ring_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) count_ring_drop);

endmodule

bind mgd_alert_dma mgd_alert_dma_chk #(.SOURCES(SOURCES)) u_mgd_alert_dma_chk (.*);
