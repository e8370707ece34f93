// Routed side path of the flow tracker from unknown register state through reset
module tb_gate_flow_side;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic carry_read_valid;
  logic carry_read_ready;
  flow_handle_t carry_read_flow;
  pkt_id_t carry_read_id;
  logic carry_resp_valid;
  pkt_id_t carry_resp_id;
  carry_t carry_resp;
  logic [SLICES-1:0] carry_write_valid;
  logic [SLICES*$bits(pkt_id_t)-1:0] carry_write_id;
  logic [SLICES*$bits(job_tag_t)-1:0] carry_write_tag;
  logic [SLICES*$bits(carry_t)-1:0] carry_write_in;
  logic carry_ack_valid;
  pkt_id_t carry_ack_id;
  job_tag_t carry_ack_tag;
  flow_handle_t carry_ack_flow;
  logic [SLICES-1:0] carry_overrun;
  logic completion_valid;
  logic completion_ready;
  flow_completion_t completion;
  logic result_valid;
  flow_result_t result;
  logic notice_valid;
  pkt_id_t notice_id;
  logic packet_write;
  logic [CELL_W-1:0] packet_write_index;
  packet_entry_t packet_write_data;
  logic notice_dec;
  logic [ENTRY_W-1:0] notice_entry;
  pkt_id_t notice_dec_id;
  logic [ENTRY_W-1:0] completion_entry;
  logic completion_drop_flow;
  logic completion_range_valid;
  logic [FLOW_GEN_W-1:0] completion_generation;
  logic range_read;
  logic [ENTRY_W-1:0] range_read_entry;
  flow_range_t range_read_data;
  logic set_drop_flow;
  logic set_range;
  logic [ENTRY_W-1:0] set_entry;
  flow_range_t set_range_data;
  logic [FLOW_RECORD_W-1:0] carry_lookup_record;
  logic carry_lookup_hit;
  logic [ENTRY_W-1:0] carry_lookup_entry;
  logic carry_read;
  logic [ENTRY_W-1:0] carry_read_entry;
  carry_t carry_read_data;
  logic carry_read_ok;
  logic carry_write;
  logic side_carry_write;
  logic side_carry_read;
  logic side_range_read;
  logic side_range_write;
  logic [ENTRY_W-1:0] carry_write_entry;
  carry_t carry_write_data;
  logic [COUNTERS-1:0] count_pulse;
  int errors;

  // The carry writes of the slices are unpacked arrays in the RTL and flat
  // ports in the netlist
  mgd_flow_side dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .carry_read_valid      (carry_read_valid),
      .carry_read_ready      (carry_read_ready),
      .carry_read_flow       (carry_read_flow),
      .carry_read_id         (carry_read_id),
      .carry_resp_valid      (carry_resp_valid),
      .carry_resp_id         (carry_resp_id),
      .carry_resp            (carry_resp),
      .carry_write_valid     (carry_write_valid),
      .carry_write_id        (carry_write_id),
      .carry_write_tag       (carry_write_tag),
      .carry_write_in        (carry_write_in),
      .carry_ack_valid       (carry_ack_valid),
      .carry_ack_id          (carry_ack_id),
      .carry_ack_tag         (carry_ack_tag),
      .carry_ack_flow        (carry_ack_flow),
      .carry_overrun         (carry_overrun),
      .completion_valid      (completion_valid),
      .completion_ready      (completion_ready),
      .completion            (completion),
      .result_valid          (result_valid),
      .result                (result),
      .notice_valid          (notice_valid),
      .notice_id             (notice_id),
      .packet_write          (packet_write),
      .packet_write_index    (packet_write_index),
      .packet_write_data     (packet_write_data),
      .notice_dec            (notice_dec),
      .notice_entry          (notice_entry),
      .notice_dec_id         (notice_dec_id),
      .completion_entry      (completion_entry),
      .completion_drop_flow  (completion_drop_flow),
      .completion_range_valid(completion_range_valid),
      .completion_generation (completion_generation),
      .range_read            (range_read),
      .range_read_entry      (range_read_entry),
      .range_read_data       (range_read_data),
      .set_drop_flow         (set_drop_flow),
      .set_range             (set_range),
      .set_entry             (set_entry),
      .set_range_data        (set_range_data),
      .carry_lookup_record   (carry_lookup_record),
      .carry_lookup_hit      (carry_lookup_hit),
      .carry_lookup_entry    (carry_lookup_entry),
      .carry_read            (carry_read),
      .carry_read_entry      (carry_read_entry),
      .carry_read_data       (carry_read_data),
      .carry_read_ok         (carry_read_ok),
      .carry_write           (carry_write),
      .side_carry_write      (side_carry_write),
      .side_carry_read       (side_carry_read),
      .side_range_read       (side_range_read),
      .side_range_write      (side_range_write),
      .carry_write_entry     (carry_write_entry),
      .carry_write_data      (carry_write_data),
      .count_pulse           (count_pulse)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the handshakes and strobes to the slices, the
  // completion port and the cache, and the counter pulses
  function automatic logic [SLICES+COUNTERS+15:0] control_outputs();
    return {
      carry_read_ready,
      carry_resp_valid,
      carry_ack_valid,
      carry_overrun,
      completion_ready,
      result_valid,
      notice_dec,
      range_read,
      set_drop_flow,
      set_range,
      carry_read,
      carry_write,
      side_carry_write,
      side_carry_read,
      side_range_read,
      side_range_write,
      count_pulse
    };
  endfunction

  // Every request is idle and every payload unknown. The cache's answers
  // that come from its reset entry flags are known, and its data is not.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    carry_read_valid = 1'b0;
    carry_read_flow = 'x;
    carry_read_id = 'x;
    carry_write_valid = '0;
    carry_write_id = 'x;
    carry_write_tag = 'x;
    carry_write_in = 'x;
    completion_valid = 1'b0;
    completion = 'x;
    notice_valid = 1'b0;
    notice_id = 'x;
    packet_write = 1'b0;
    packet_write_index = 'x;
    packet_write_data = 'x;
    completion_drop_flow = 1'b0;
    completion_range_valid = 1'b0;
    completion_generation = 'x;
    range_read_data = 'x;
    carry_lookup_hit = 1'b0;
    carry_lookup_entry = 'x;
    carry_read_data = 'x;
    carry_read_ok = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
