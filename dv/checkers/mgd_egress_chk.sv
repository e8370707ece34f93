// Bound checker of mgd_egress
module mgd_egress_chk
  import mgd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          egress_job_valid,
    input logic                          egress_job_ready,
    input pkt_id_t                       egress_job_id,
    input logic         [ PKT_LEN_W-1:0] egress_job_len,
    input logic                          egress_read_valid,
    input logic         [    CELL_W-1:0] egress_read_cell,
    input logic                          egress_read_ready,
    input logic                          egress_data_valid,
    input logic                          egress_free_valid,
    input logic                          egress_free_ready,
    input logic         [    CELL_W-1:0] egress_free_head,
    input logic                          egress_tvalid,
    input logic                          egress_tready,
    input logic         [    DATA_W-1:0] egress_tdata,
    input logic         [BEAT_BYTES-1:0] egress_tkeep,
    input logic                          egress_tlast,
    input egress_user_t                  egress_tuser,
    input logic                          read_tag_valid,
    input logic                          beat_in_ready
);

  // Job intake
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_job_valid && !egress_job_ready |=> egress_job_valid && $stable(
      egress_job_id
  ) && $stable(
      egress_job_len
  ));
  a_job_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_job_valid |-> egress_job_len >= PKT_LEN_W'(1)
      && egress_job_len <= PKT_LEN_W'(MAX_PKT_BYTES));
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !egress_job_ready && !egress_tvalid
      && !egress_read_valid && !egress_free_valid);

  // Buffer side
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_read_valid && !egress_read_ready |=> egress_read_valid
      && $stable(
      egress_read_cell
  ));
  a_data_on_tag :
  assert property (@(posedge clk) disable iff (!rst_n) egress_data_valid == read_tag_valid);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_tag_valid |-> beat_in_ready);
  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_free_valid && !egress_free_ready |=> egress_free_valid && $stable(
      egress_free_head
  ));

  // A packet is freed only after its last beat has left
  logic [15:0] packets_sent_q;
  logic [15:0] packets_freed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_sent_q  <= '0;
      packets_freed_q <= '0;
    end else begin
      if (egress_tvalid && egress_tready && egress_tlast) packets_sent_q <= packets_sent_q + 1'b1;
      if (egress_free_valid && egress_free_ready) packets_freed_q <= packets_freed_q + 1'b1;
    end
  end

  a_free_after_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_free_valid |-> packets_freed_q != packets_sent_q);

  // Stream out
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid && !egress_tready |=> egress_tvalid && $stable(
      egress_tdata
  ) && $stable(
      egress_tkeep
  ) && $stable(
      egress_tlast
  ) && $stable(
      egress_tuser
  ));
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> egress_tkeep[0] && ((egress_tkeep & (egress_tkeep + 1'b1)) == '0));
  a_keep_full_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid && !egress_tlast |-> &egress_tkeep);
  a_last_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !egress_tvalid |-> !egress_tlast);
  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_tvalid |-> egress_tuser.status != 2'd3);

  // Test plan cover points
  c_egress_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) egress_tvalid && !egress_tready);

endmodule

bind mgd_egress mgd_egress_chk u_egress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .egress_job_valid(egress_job_valid),
    .egress_job_ready(egress_job_ready),
    .egress_job_id(egress_job_id),
    .egress_job_len(egress_job_len),
    .egress_read_valid(egress_read_valid),
    .egress_read_cell(egress_read_cell),
    .egress_read_ready(egress_read_ready),
    .egress_data_valid(egress_data_valid),
    .egress_free_valid(egress_free_valid),
    .egress_free_ready(egress_free_ready),
    .egress_free_head(egress_free_head),
    .egress_tvalid(egress_tvalid),
    .egress_tready(egress_tready),
    .egress_tdata(egress_tdata),
    .egress_tkeep(egress_tkeep),
    .egress_tlast(egress_tlast),
    .egress_tuser(egress_tuser),
    .read_tag_valid(tag_valid_q[1]),
    .beat_in_ready(beat_in_ready)
);
