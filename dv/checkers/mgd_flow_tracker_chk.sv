// Bound checker of mgd_flow_tracker: handshakes, reset, the miss limit and
// stale records
module mgd_flow_tracker_chk
  import mgd_pkg::*;
#(
    localparam int unsigned PENDING = 2 << DRAM_ID_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           index_ready,
    input logic                           desc_ready,
    input logic                           flow_desc_valid,
    input logic                           flow_desc_ready,
    input flow_desc_t                     flow_desc,
    input logic                           carry_resp_valid,
    input logic                           carry_ack_valid,
    input logic                           result_valid,
    input logic                           completion_ready,
    input logic                           carry_read_ready,
    input logic       [       SLICES-1:0] carry_overrun,
    input logic       [    DRAM_ID_W-1:0] dram_awid,
    input logic       [  DRAM_ADDR_W-1:0] dram_awaddr,
    input logic       [              7:0] dram_awlen,
    input logic                           dram_awvalid,
    input logic                           dram_awready,
    input logic       [  DRAM_DATA_W-1:0] dram_wdata,
    input logic                           dram_wlast,
    input logic                           dram_wvalid,
    input logic                           dram_wready,
    input logic       [    DRAM_ID_W-1:0] dram_arid,
    input logic       [  DRAM_ADDR_W-1:0] dram_araddr,
    input logic       [              7:0] dram_arlen,
    input logic                           dram_arvalid,
    input logic                           dram_arready,
    input logic                           dram_bready,
    input logic                           dram_rvalid,
    input logic                           dram_rready,
    input logic                           dram_rlast,
    input logic       [       SLICES-1:0] carry_write_valid,
    input pkt_id_t                        carry_write_id   [ SLICES],
    input pkt_id_t                        carry_ack_id,
    input logic                           fill_valid,
    input logic                           fill_error,
    input logic                           fill_stale,
    input logic                           stale_read,
    input logic       [FLOW_RECORD_W-1:0] stale_read_record,
    input logic       [      PENDING-1:0] pending_valid,
    input logic       [FLOW_RECORD_W-1:0] pending_record   [PENDING],
    input logic                           parked_any,
    input logic                           fill_list_linked,
    input logic                           misses_any
);

  // Quiet in reset. Checked from the second edge in reset, because a reset
  // that starts low has no negedge and the flops take it at the first edge.
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !desc_ready && !flow_desc_valid &&
      !carry_resp_valid && !carry_ack_valid && !result_valid && !completion_ready &&
      !carry_read_ready && !dram_arvalid && !dram_awvalid && !dram_wvalid && !dram_rready &&
      !dram_bready);
  a_closed_until_clear :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready |-> index_ready);

  // Handshakes hold
  a_flow_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_desc_valid && !flow_desc_ready |=> flow_desc_valid && $stable(
      flow_desc
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_arvalid && !dram_arready |=> dram_arvalid &&
      $stable(
      {dram_arid, dram_araddr, dram_arlen}
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_awvalid && !dram_awready |=> dram_awvalid &&
      $stable(
      {dram_awid, dram_awaddr, dram_awlen}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_wvalid && !dram_wready |=> dram_wvalid && $stable(
      {dram_wdata, dram_wlast}
  ));

  // A slice never sends a carry while its last one is still held
  a_carry_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) carry_overrun == '0);

  // Reads in flight, counted at the bus
  int reads_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open <= 0;
    end else begin
      reads_open <= reads_open + int'(dram_arvalid && dram_arready) - int'(dram_rvalid && dram_rready && dram_rlast);
    end
  end

  a_misses_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= int'(FLOW_MISSES));

  // A record's stale bit is read only once no write-back of it is in flight,
  // and a stale record is filled as untrusted
  logic stale_read_pending;

  always_comb begin
    stale_read_pending = 1'b0;
    for (int entry = 0; entry < PENDING; entry++) begin
      if (pending_valid[entry] && pending_record[entry] == stale_read_record) begin
        stale_read_pending = 1'b1;
      end
    end
  end

  a_stale_bit_settled :
  assert property (@(posedge clk) disable iff (!rst_n) stale_read |-> !stale_read_pending);
  a_stale_fill_untrusted :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && fill_stale |-> fill_error);

  // A parked lookup waits on a miss that is still open, so it leaves once
  // DRAM answers, whatever the overload did meanwhile
  a_parked_has_miss :
  assert property (@(posedge clk) disable iff (!rst_n) parked_any |-> misses_any);

  // The parking links of a lookup are written a cycle after C0, and a fill
  // never comes that soon after its miss opened
  a_fill_list_linked :
  assert property (@(posedge clk) disable iff (!rst_n) fill_list_linked);

  // A carry write waits in its holding register until at most the SLICES-th
  // cycle after it and is acknowledged two cycles after it leaves
  localparam int unsigned ACK_WAIT_MAX = SLICES + 2;

  logic [SLICES-1:0] ack_waiting_q;
  pkt_id_t ack_waiting_id_q[SLICES];
  logic [7:0] ack_age_q[SLICES];

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_carry_ack
    logic acked;

    assign acked = carry_ack_valid && ack_waiting_q[slice]
        && carry_ack_id == ack_waiting_id_q[slice];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_waiting_q[slice] <= 1'b0;
        ack_age_q[slice] <= '0;
      end else if (carry_write_valid[slice]) begin
        ack_waiting_q[slice] <= 1'b1;
        ack_age_q[slice] <= '0;
      end else begin
        if (acked) ack_waiting_q[slice] <= 1'b0;
        if (ack_waiting_q[slice] && !acked && ack_age_q[slice] != '1) begin
          ack_age_q[slice] <= ack_age_q[slice] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (carry_write_valid[slice]) ack_waiting_id_q[slice] <= carry_write_id[slice];
    end

    a_carry_ack_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ack_waiting_q[slice] || 32'(ack_age_q[slice]) < ACK_WAIT_MAX);
  end

endmodule

bind mgd_flow_tracker mgd_flow_tracker_chk u_flow_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .index_ready(index_ready),
    .desc_ready(desc_ready),
    .flow_desc_valid(flow_desc_valid),
    .flow_desc_ready(flow_desc_ready),
    .flow_desc(flow_desc),
    .carry_resp_valid(carry_resp_valid),
    .carry_ack_valid(carry_ack_valid),
    .result_valid(result_valid),
    .completion_ready(completion_ready),
    .carry_read_ready(carry_read_ready),
    .carry_overrun(carry_overrun),
    .dram_awid(dram_awid),
    .dram_awaddr(dram_awaddr),
    .dram_awlen(dram_awlen),
    .dram_awvalid(dram_awvalid),
    .dram_awready(dram_awready),
    .dram_wdata(dram_wdata),
    .dram_wlast(dram_wlast),
    .dram_wvalid(dram_wvalid),
    .dram_wready(dram_wready),
    .dram_arid(dram_arid),
    .dram_araddr(dram_araddr),
    .dram_arlen(dram_arlen),
    .dram_arvalid(dram_arvalid),
    .dram_arready(dram_arready),
    .dram_bready(dram_bready),
    .dram_rvalid(dram_rvalid),
    .dram_rready(dram_rready),
    .dram_rlast(dram_rlast),
    .carry_write_valid(carry_write_valid),
    .carry_write_id(carry_write_id),
    .carry_ack_id(carry_ack_id),
    .fill_valid(fill_valid),
    .fill_error(fill_error),
    .fill_stale(fill_stale),
    .stale_read(u_dram.ar_load),
    .stale_read_record(u_dram.miss_record_q[u_dram.read_index]),
    .pending_valid(u_dram.pending_valid_q),
    .pending_record(u_dram.pending_record_q),
    .parked_any(|u_cache.u_park.park_used_q || u_cache.u_park.link_valid_q),
    .fill_list_linked(!u_cache.u_park.fill_fetch ||
        u_cache.u_park.list_busy_q[u_cache.u_park.dram_fill_miss]),
    .misses_any(misses_open != 0)
);
