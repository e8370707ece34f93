// Logic of the top between its units: the verdict gate of each slice, the
// overload flag, the ingress and status enables and the counter events.
//
// The amounts that several slices can report in one cycle are summed over
// three registered stages (the slice outputs, two halves, the total), so the
// unrecorded-event count reaches the register block three cycles after the
// verdict that carries it.
module mgd_top_glue
  import mgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ingress and status enables
    input  logic parser_ready,
    input  logic release_sweep_done,
    input  logic dispatch_sweep_done,
    input  logic flow_index_ready,
    output logic admit_enable,
    output logic status_ready,

    // Overload
    input  logic [CELL_W:0] buffer_cells_used,
    input  logic [CELL_W:0] overload_threshold,
    output logic            overload_active,

    // Verdicts of the slices, held until the dispatcher lets their flow go
    input  logic [SLICES-1:0] slice_verdict_valid,
    output logic [SLICES-1:0] slice_verdict_ready,
    input  logic [SLICES-1:0] slice_finish_ok,
    output logic [SLICES-1:0] slice_done,
    output logic [SLICES-1:0] finished_verdict_valid,
    input  logic [SLICES-1:0] finished_verdict_ready,
    output logic [SLICES-1:0] alert_verdict_valid,

    // Descriptors to the alert DMA
    input  logic parser_desc_valid,
    input  logic parser_desc_ready,
    output logic alert_desc_valid,

    // Counter events
    input  logic                                      ingress_beat_valid,
    input  logic                                      ingress_last,
    input  ingress_user_t                             ingress_user,
    input  logic                                      count_sent_valid,
    input  logic          [               PORT_W-1:0] count_sent_port,
    input  logic                                      count_mac_error_valid,
    input  logic          [               PORT_W-1:0] count_mac_error_port,
    input  logic                                      count_class_valid,
    input  pkt_class_e                                count_class,
    input  logic                                      count_verdict_valid,
    input  action_e                                   count_verdict_action,
    input  logic                                      count_group_valid,
    input  logic          [         STAT_GROUP_W-1:0] count_group,
    input  logic                                      count_overload_forward,
    input  logic                                      count_overload_drop,
    input  logic                                      count_no_table_forward,
    input  logic                                      count_no_table_drop,
    input  logic                                      count_class_drop,
    input  logic                                      count_flow_drop_valid,
    input  logic                                      alert_count_written,
    input  logic                                      alert_count_ring_drop,
    input  logic                                      alert_count_queue_drop,
    input  logic                                      alert_count_write_error,
    input  logic          [             COUNTERS-1:0] flow_count_pulse,
    input  logic          [               SLICES-1:0] slice_carry_mismatch,
    input  logic          [               SLICES-1:0] slice_unrecorded_valid,
    input  logic          [        EVENT_COUNT_W-1:0] slice_unrecorded       [SLICES],
    output logic          [             COUNTERS-1:0] counter_increment,
    output logic          [                SLICE_W:0] carry_mismatch_amount,
    output logic                                      unrecorded_valid,
    output logic          [EVENT_COUNT_W+SLICE_W-1:0] unrecorded_amount,
    output logic          [                      1:0] drop_flow_amount
);

  localparam int unsigned UNRECORDED_W = EVENT_COUNT_W + SLICE_W;
  localparam int unsigned FIRST_HALF = (SLICES + 1) / 2;

  // Enables
  assign admit_enable = parser_ready && release_sweep_done && dispatch_sweep_done
      && flow_index_ready;
  assign status_ready = release_sweep_done && dispatch_sweep_done && flow_index_ready;

  // The tracker's head applies the overload policy to lookups that miss
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overload_active <= 1'b0;
    end else begin
      overload_active <= buffer_cells_used > overload_threshold;
    end
  end

  // Verdict gate
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    assign finished_verdict_valid[slice] = slice_verdict_valid[slice] && slice_finish_ok[slice];
    assign slice_verdict_ready[slice] = finished_verdict_ready[slice] && slice_finish_ok[slice];
    assign slice_done[slice] = slice_verdict_valid[slice] && slice_verdict_ready[slice];
  end

  // The completion path takes one slice verdict a cycle, so at most one
  // verdict reaches the alert DMA in any cycle
  assign alert_verdict_valid = finished_verdict_valid & finished_verdict_ready;
  assign alert_desc_valid = parser_desc_valid && parser_desc_ready;

  // Counter increments
  always_comb begin
    counter_increment = '0;
    if (ingress_beat_valid && ingress_last) begin
      counter_increment[CNT_RX_PORT+int'(ingress_user.port)] = 1'b1;
    end
    if (count_sent_valid) begin
      counter_increment[CNT_TX_PORT+int'(count_sent_port)] = 1'b1;
    end
    if (count_mac_error_valid) begin
      counter_increment[CNT_MAC_ERROR_PORT+int'(count_mac_error_port)] = 1'b1;
    end
    if (count_class_valid) begin
      counter_increment[CNT_CLASS+int'(count_class)] = 1'b1;
    end
    if (count_verdict_valid) begin
      counter_increment[CNT_ACTION+int'(count_verdict_action)] = 1'b1;
    end
    counter_increment[CNT_OVERLOAD_FORWARD] = count_overload_forward;
    counter_increment[CNT_OVERLOAD_DROP] = count_overload_drop;
    counter_increment[CNT_NO_TABLE_FORWARD] = count_no_table_forward;
    counter_increment[CNT_NO_TABLE_DROP] = count_no_table_drop;
    counter_increment[CNT_CLASS_DROP] = count_class_drop;
    counter_increment[CNT_ALERT_WRITTEN] = alert_count_written;
    counter_increment[CNT_ALERT_DROPPED] = alert_count_ring_drop;
    counter_increment[CNT_ALERT_QUEUE_DROP] = alert_count_queue_drop;
    counter_increment[CNT_ALERT_WRITE_ERROR] = alert_count_write_error;
    if (count_group_valid) begin
      counter_increment[CNT_STAT_GROUP+int'(count_group)] = 1'b1;
    end
    counter_increment = counter_increment | flow_count_pulse;
    counter_increment[CNT_DROP_FLOW] = 1'b0;
  end

  // The tracker and the release scheduler can both count a drop-flow packet
  // in one cycle, so the register block takes their sum
  assign drop_flow_amount = 2'(flow_count_pulse[CNT_DROP_FLOW]) + 2'(count_flow_drop_valid);

  // Carry mismatches of all slices
  logic [SLICE_W:0] carry_mismatch_sum;

  always_comb begin
    carry_mismatch_sum = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      carry_mismatch_sum = carry_mismatch_sum + (SLICE_W + 1)'(slice_carry_mismatch[slice]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_mismatch_amount <= '0;
    end else begin
      carry_mismatch_amount <= carry_mismatch_sum;
    end
  end

  // Unrecorded events, first the slice outputs
  logic unrecorded_valid_s1;
  logic [EVENT_COUNT_W-1:0] unrecorded_s1[SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrecorded_valid_s1 <= 1'b0;
      for (int slice = 0; slice < SLICES; slice++) begin
        unrecorded_s1[slice] <= '0;
      end
    end else begin
      unrecorded_valid_s1 <= |slice_unrecorded_valid;
      for (int slice = 0; slice < SLICES; slice++) begin
        unrecorded_s1[slice] <= slice_unrecorded_valid[slice] ? slice_unrecorded[slice] : '0;
      end
    end
  end

  // Two halves
  logic unrecorded_valid_s2;
  logic [UNRECORDED_W-1:0] unrecorded_half[2];
  logic [UNRECORDED_W-1:0] unrecorded_half_s2[2];

  always_comb begin
    unrecorded_half = '{default: '0};
    for (int slice = 0; slice < SLICES; slice++) begin
      if (slice < FIRST_HALF) begin
        unrecorded_half[0] = unrecorded_half[0] + UNRECORDED_W'(unrecorded_s1[slice]);
      end else begin
        unrecorded_half[1] = unrecorded_half[1] + UNRECORDED_W'(unrecorded_s1[slice]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrecorded_valid_s2 <= 1'b0;
      unrecorded_half_s2  <= '{default: '0};
    end else begin
      unrecorded_valid_s2 <= unrecorded_valid_s1;
      unrecorded_half_s2  <= unrecorded_half;
    end
  end

  // Total
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unrecorded_valid  <= 1'b0;
      unrecorded_amount <= '0;
    end else begin
      unrecorded_valid  <= unrecorded_valid_s2;
      unrecorded_amount <= unrecorded_half_s2[0] + unrecorded_half_s2[1];
    end
  end

  // Fields left to other units
  /* verilator lint_off UNUSEDSIGNAL */  // the policy counts MAC errors by its own port
  logic unused_user;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_user = ingress_user.mac_error;

endmodule
