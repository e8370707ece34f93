// Scan policy of each packet, decided ahead of the flow tracker
//
// A descriptor is decided from its class and the policy registers as it
// enters, because the tracker needs to know whether the packet will be
// scanned. The descriptor and its scan flag leave for the flow tracker's
// queue through a skid buffer, and the fate of an unscanned packet goes to
// the dispatcher's fate table by head cell a cycle after the decision,
// because the tracker reorders packets of different flows. The tracker
// applies the overload policy once more at its head, to packets that miss
// its cache, and hands that fate to the dispatcher with the descriptor.
module mgd_dispatch_policy
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     desc_valid,
    output logic                     desc_ready,
    input  pkt_desc_t                desc,
    input  logic                     scan_enable,
    input  logic                     fail_closed,
    input  logic       [CLASSES-1:0] class_drop,
    input  logic       [   CELL_W:0] overload_threshold,
    input  logic       [   CELL_W:0] buffer_cells_used,
    input  logic                     image_valid,
    // to the flow tracker
    output logic                     tracker_desc_valid,
    input  logic                     tracker_desc_ready,
    output pkt_desc_t                tracker_desc,
    output logic                     tracker_desc_scan,
    // to the dispatcher's fate table
    output logic                     fate_valid,
    output logic       [ CELL_W-1:0] fate_head,
    output fate_t                    fate,
    // counter pulses
    output logic                     count_class_valid,
    output pkt_class_e               count_class,
    output logic                     count_mac_error_valid,
    output logic       [ PORT_W-1:0] count_mac_error_port,
    output logic                     count_overload_drop,
    output logic                     count_no_table_drop,
    output logic                     count_class_drop
);

  logic  desc_take;
  logic  scanned_class;
  logic  class_drop_bit;
  logic  overloaded;
  logic  decide_no_table;
  logic  decide_overload;
  logic  decide_scan;
  fate_t decide_fate;

  assign scanned_class = (desc.pkt_class == CLASS_TCP) || (desc.pkt_class == CLASS_UDP);
  assign class_drop_bit = (32'(desc.pkt_class) < CLASSES) ? class_drop[desc.pkt_class] : 1'b1;
  assign overloaded = buffer_cells_used > overload_threshold;
  assign decide_no_table = scanned_class && (!image_valid || !scan_enable);
  assign decide_overload = scanned_class && !decide_no_table && overloaded;
  assign decide_scan = scanned_class && !decide_no_table && !decide_overload;

  // Fate of the packet
  always_comb begin
    decide_fate = '0;
    if (desc.pkt_class == CLASS_MAC_ERROR) begin
      decide_fate.drop   = 1'b1;
      decide_fate.reason = DROP_MAC_ERROR;
    end else if (!scanned_class) begin
      decide_fate.drop   = class_drop_bit;
      decide_fate.reason = class_drop_bit ? DROP_CLASS : DROP_NONE;
    end else if (decide_no_table) begin
      decide_fate.drop   = fail_closed;
      decide_fate.reason = fail_closed ? DROP_NO_TABLE : DROP_NONE;
      decide_fate.cause  = CAUSE_NO_TABLE;
    end else if (decide_overload) begin
      decide_fate.drop   = fail_closed;
      decide_fate.reason = fail_closed ? DROP_OVERLOAD : DROP_NONE;
      decide_fate.cause  = CAUSE_OVERLOAD;
    end
  end

  // Descriptor and scan flag to the flow tracker
  logic [$bits(pkt_desc_t):0] tracker_out;

  mgd_skid #(
      .WIDTH($bits(pkt_desc_t) + 1)
  ) u_tracker_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(desc_valid),
      .in_ready(desc_ready),
      .in_data({desc, decide_scan}),
      .out_valid(tracker_desc_valid),
      .out_ready(tracker_desc_ready),
      .out_data(tracker_out)
  );

  assign {tracker_desc, tracker_desc_scan} = tracker_out;
  assign desc_take = desc_valid && desc_ready;

  // Fate, a cycle after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fate_valid <= 1'b0;
    end else begin
      fate_valid <= desc_take;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take) begin
      fate_head <= desc.id.head;
      fate <= decide_fate;
    end
  end

  // Counter pulses. A drop is final here. A forwarded packet can still be
  // dropped by its flow, so release counts it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_class_valid <= 1'b0;
      count_mac_error_valid <= 1'b0;
      count_overload_drop <= 1'b0;
      count_no_table_drop <= 1'b0;
      count_class_drop <= 1'b0;
    end else begin
      count_class_valid <= desc_take;
      count_mac_error_valid <= desc_take && (desc.pkt_class == CLASS_MAC_ERROR);
      count_overload_drop <= desc_take && decide_overload && fail_closed;
      count_no_table_drop <= desc_take && decide_no_table && fail_closed;
      count_class_drop <= desc_take && decide_fate.drop && (decide_fate.reason == DROP_CLASS);
    end
  end

  always_ff @(posedge clk) begin
    if (desc_take) begin
      count_class <= desc.pkt_class;
      count_mac_error_port <= desc.port;
    end
  end

endmodule
