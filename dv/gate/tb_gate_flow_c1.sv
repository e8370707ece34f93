// Routed C1 stage of the flow cache from unknown register state through reset
module tb_gate_flow_c1;
  timeunit 1ps; timeprecision 1ps;
  import mgd_pkg::*;
  import mgd_flow_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned IDLE_CYCLES = 16;

  logic clk;
  logic rst_n;
  logic [63:0] time_ns;
  logic [31:0] flow_timeout;
  logic take_fill;
  logic take_replay;
  logic fill_error;
  flow_record_t fill_record;
  flow_op_t replay_op;
  logic [FLOW_RECORD_W-1:0] replay_record;
  kind_e index_kind;
  logic index_shed;
  logic fail_closed;
  flow_op_t in_op;
  logic [FLOW_RECORD_W-1:0] c0_record;
  logic c1_valid_next;
  logic [ENTRY_W-1:0] c1_entry_next;
  logic [FLOW_SET_W-1:0] capture_set;
  logic writeback;
  logic [ENTRIES-1:0][FLOW_GEN_W-1:0] generation_q;
  logic [ENTRIES-1:0] carry_ok_q;
  logic [ENTRIES-1:0] range_valid_q;
  logic [ENTRIES-1:0] drop_flow_q;
  logic [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q;
  logic [ENTRIES-1:0] last_valid_q;
  logic [ENTRIES-1:0] untrusted_q;
  logic [FLOW_GEN_W-1:0] next_generation_q;
  logic late_valid_q;
  logic late_fresh_q;
  logic [ENTRY_W-1:0] late_entry_q;
  logic [FLOW_GEN_W-1:0] late_generation_q;
  logic c1_write_q;
  logic [ENTRY_W-1:0] c1_write_entry_q;
  logic [$bits(flow_key_t)+$bits(flow_tcp_t)-1:0] l_read_raw;
  flow_range_t range_read_data;
  carry_t carry_read_data;
  logic l_write;
  logic [ENTRY_W-1:0] l_write_entry;
  flow_key_t l_write_key;
  flow_tcp_t l_write_tcp;
  logic writeback_data_valid;
  flow_record_t writeback_data;
  logic notice_dec;
  logic [ENTRY_W-1:0] notice_entry;
  pkt_id_t notice_id;
  logic notice_last;
  logic [ENTRY_W-1:0] notice_last_entry_q;
  logic c1_held;
  logic c1_valid_q;
  kind_e c1_kind_q;
  flow_op_t c1_op_q;
  logic [ENTRY_W-1:0] c1_entry_q;
  logic c1_update;
  logic c1_mismatch;
  logic c1_give_up;
  logic c1_finish;
  logic restart;
  logic out_push;
  flow_desc_t out_desc;
  logic rematch_push;
  flow_op_t rematch_op;
  logic packet_write;
  logic [CELL_W-1:0] packet_write_index;
  packet_entry_t packet_write_data;
  logic [COUNTERS-1:0] count_pulse;
  int errors;

  mgd_flow_c1 dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .time_ns             (time_ns),
      .flow_timeout        (flow_timeout),
      .take_fill           (take_fill),
      .take_replay         (take_replay),
      .fill_error          (fill_error),
      .fill_record         (fill_record),
      .replay_op           (replay_op),
      .replay_record       (replay_record),
      .index_kind          (index_kind),
      .index_shed          (index_shed),
      .fail_closed         (fail_closed),
      .in_op               (in_op),
      .c0_record           (c0_record),
      .c1_valid_next       (c1_valid_next),
      .c1_entry_next       (c1_entry_next),
      .capture_set         (capture_set),
      .writeback           (writeback),
      .generation_q        (generation_q),
      .carry_ok_q          (carry_ok_q),
      .range_valid_q       (range_valid_q),
      .drop_flow_q         (drop_flow_q),
      .in_flight_q         (in_flight_q),
      .last_valid_q        (last_valid_q),
      .untrusted_q         (untrusted_q),
      .next_generation_q   (next_generation_q),
      .late_valid_q        (late_valid_q),
      .late_fresh_q        (late_fresh_q),
      .late_entry_q        (late_entry_q),
      .late_generation_q   (late_generation_q),
      .c1_write_q          (c1_write_q),
      .c1_write_entry_q    (c1_write_entry_q),
      .l_read_raw          (l_read_raw),
      .range_read_data     (range_read_data),
      .carry_read_data     (carry_read_data),
      .l_write             (l_write),
      .l_write_entry       (l_write_entry),
      .l_write_key         (l_write_key),
      .l_write_tcp         (l_write_tcp),
      .writeback_data_valid(writeback_data_valid),
      .writeback_data      (writeback_data),
      .notice_dec          (notice_dec),
      .notice_entry        (notice_entry),
      .notice_id           (notice_id),
      .notice_last         (notice_last),
      .notice_last_entry_q (notice_last_entry_q),
      .c1_held             (c1_held),
      .c1_valid_q          (c1_valid_q),
      .c1_kind_q           (c1_kind_q),
      .c1_op_q             (c1_op_q),
      .c1_entry_q          (c1_entry_q),
      .c1_update           (c1_update),
      .c1_mismatch         (c1_mismatch),
      .c1_give_up          (c1_give_up),
      .c1_finish           (c1_finish),
      .restart             (restart),
      .out_push            (out_push),
      .out_desc            (out_desc),
      .rematch_push        (rematch_push),
      .rematch_op          (rematch_op),
      .packet_write        (packet_write),
      .packet_write_index  (packet_write_index),
      .packet_write_data   (packet_write_data),
      .count_pulse         (count_pulse)
  );

  initial begin
    clk = 1'b0;
    forever #1250 clk = !clk;
  end

  // Control outputs: the array and write-back strobes, the notice strobe,
  // the state flags of C1, the pushes and the counter pulses. The restart
  // flag is left out. It is decoded from C1's kind register, which has no
  // reset, and the cache reads it only with c1_update, so it stays unknown
  // until the first op reaches C1.
  function automatic logic [COUNTERS+10:0] control_outputs();
    return {
      l_write,
      writeback_data_valid,
      notice_last,
      c1_valid_q,
      c1_update,
      c1_mismatch,
      c1_give_up,
      c1_finish,
      out_push,
      rematch_push,
      packet_write,
      count_pulse
    };
  endfunction

  // C0 passes nothing on. The cache's entry flags and late-write strobes
  // are reset registers there and known here, while the entry generations
  // have no reset. The settings and the time are known, and every op,
  // record and array read is unknown.
  initial begin
    errors = 0;
    rst_n = 1'b0;
    time_ns = 64'd0;
    flow_timeout = 32'd1_000_000;
    take_fill = 1'b0;
    take_replay = 1'b0;
    fill_error = 1'bx;
    fill_record = 'x;
    replay_op = 'x;
    replay_record = 'x;
    index_kind = kind_e'('x);
    index_shed = 1'b0;
    fail_closed = 1'b0;
    in_op = 'x;
    c0_record = 'x;
    c1_valid_next = 1'b0;
    c1_entry_next = 'x;
    capture_set = 'x;
    writeback = 1'b0;
    generation_q = 'x;
    carry_ok_q = '0;
    range_valid_q = '0;
    drop_flow_q = '0;
    in_flight_q = '0;
    last_valid_q = '0;
    untrusted_q = '0;
    next_generation_q = '0;
    late_valid_q = 1'b0;
    late_fresh_q = 1'bx;
    late_entry_q = 'x;
    late_generation_q = 'x;
    c1_write_q = 1'b0;
    c1_write_entry_q = 'x;
    l_read_raw = 'x;
    range_read_data = 'x;
    carry_read_data = 'x;
    notice_dec = 1'b0;
    notice_entry = 'x;
    notice_id = 'x;
    c1_held = 1'b0;

    `include "dv/gate/mgd_gate_reset_check.svh"
  end
endmodule
