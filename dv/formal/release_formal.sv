// Formal environment of the release scheduler
module release_formal
  import mgd_pkg::*;
(
    input logic                          clk,
    input logic                          link_valid,
    input release_link_t                 link,
    input logic                          direct_valid,
    input release_verdict_t              direct,
    input logic             [SLICES-1:0] slice_verdict_valid,
    input verdict_t                      slice_verdict      [SLICES],
    input logic                          egress_job_ready,
    input logic                          drop_ready
);

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic sweep_done;
  logic link_ready;
  logic direct_ready;
  logic [SLICES-1:0] slice_verdict_ready;
  logic egress_job_valid;
  pkt_id_t egress_job_id;
  logic [PKT_LEN_W-1:0] egress_job_len;
  egress_user_t egress_job_user;
  logic drop_valid;
  pkt_id_t drop_id;
  logic [PKT_LEN_W-1:0] drop_len;
  drop_reason_e drop_reason;
  logic release_notice_valid;
  pkt_id_t release_notice_id;
  logic count_flow_drop_valid;
  logic count_overload_forward;
  logic count_no_table_forward;

  mgd_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .link_valid(link_valid),
      .link_ready(link_ready),
      .link(link),
      .direct_valid(direct_valid),
      .direct_ready(direct_ready),
      .direct(direct),
      .slice_verdict_valid(slice_verdict_valid),
      .slice_verdict_ready(slice_verdict_ready),
      .slice_verdict(slice_verdict),
      .egress_job_valid(egress_job_valid),
      .egress_job_ready(egress_job_ready),
      .egress_job_id(egress_job_id),
      .egress_job_len(egress_job_len),
      .egress_job_user(egress_job_user),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_id(drop_id),
      .drop_len(drop_len),
      .drop_reason(drop_reason),
      .release_notice_valid(release_notice_valid),
      .release_notice_id(release_notice_id),
      .count_flow_drop_valid(count_flow_drop_valid),
      .count_overload_forward(count_overload_forward),
      .count_no_table_forward(count_no_table_forward)
  );

  // Packets in the scheduler, by head cell: linked and not yet released,
  // with a verdict, and waiting on a predecessor that was in when linked
  logic [CELLS-1:0] alive_q;
  logic [CELLS-1:0] verdict_q;
  logic [PKT_GEN_W-1:0] gen_q[CELLS];
  logic [CELLS-1:0] waits_q;
  logic [CELLS-1:0] successor_valid_q;
  logic [CELL_W-1:0] successor_q[CELLS];

  logic link_take;
  logic pred_alive;
  logic [SLICES:0] verdict_take;
  pkt_id_t verdict_id[SLICES+1];

  assign link_take = link_valid && link_ready;
  // A predecessor whose release notice is out in this cycle has gone
  assign pred_alive = link.pred_valid && alive_q[link.pred.head]
      && (gen_q[link.pred.head] == link.pred.gen)
      && !(release_notice_valid && release_notice_id.head == link.pred.head);

  always_comb begin
    for (int unsigned source = 0; source < SLICES; source++) begin
      verdict_take[source] = slice_verdict_valid[source] && slice_verdict_ready[source];
      verdict_id[source]   = slice_verdict[source].id;
    end
    verdict_take[SLICES] = direct_valid && direct_ready;
    verdict_id[SLICES]   = direct.id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= '0;
      verdict_q <= '0;
      waits_q <= '0;
      successor_valid_q <= '0;
    end else begin
      if (release_notice_valid) begin
        alive_q[release_notice_id.head] <= 1'b0;
        successor_valid_q[release_notice_id.head] <= 1'b0;
        if (successor_valid_q[release_notice_id.head]) begin
          waits_q[successor_q[release_notice_id.head]] <= 1'b0;
        end
      end
      for (int unsigned source = 0; source <= SLICES; source++) begin
        if (verdict_take[source]) verdict_q[verdict_id[source].head] <= 1'b1;
      end
      if (link_take) begin
        alive_q[link.id.head] <= 1'b1;
        verdict_q[link.id.head] <= 1'b0;
        gen_q[link.id.head] <= link.id.gen;
        waits_q[link.id.head] <= pred_alive;
        successor_valid_q[link.id.head] <= 1'b0;
        if (pred_alive) begin
          successor_valid_q[link.pred.head] <= 1'b1;
          successor_q[link.pred.head] <= link.id.head;
        end
      end
    end
  end

  // Dispatcher and slices: a new packet takes a head cell that is free, a
  // packet gets one successor, and one verdict after its link
  always_comb begin
    if (rst_n) begin
      assume (!link_valid || !alive_q[link.id.head]);
      assume (!link_valid || !pred_alive || !successor_valid_q[link.pred.head]);
      for (int unsigned source = 0; source <= SLICES; source++) begin
        if ((source == SLICES) ? direct_valid : slice_verdict_valid[source]) begin
          assume (alive_q[verdict_id[source].head]);
          assume (gen_q[verdict_id[source].head] == verdict_id[source].gen);
          assume (!verdict_q[verdict_id[source].head]);
          assume (!link_valid || link.id.head != verdict_id[source].head);
        end
      end
      for (int unsigned first = 0; first <= SLICES; first++) begin
        for (int unsigned second = first + 1; second <= SLICES; second++) begin
          if (((first == SLICES) ? direct_valid : slice_verdict_valid[first])
              && ((second == SLICES) ? direct_valid : slice_verdict_valid[second])) begin
            assume (verdict_id[first].head != verdict_id[second].head);
          end
        end
      end
    end else begin
      assume (!link_valid && !direct_valid && slice_verdict_valid == '0);
    end
  end

`ifdef RELEASE_ONE_FLOW
  // One flow of four packets on head cells 0 to 3 in turn, each linked
  // behind the one before, which keeps the run short enough to reach the
  // third release from the hand-off queue
  pkt_id_t last_id_q;
  logic [2:0] links_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      links_q <= '0;
    end else if (link_take) begin
      links_q <= links_q + 1'b1;
      last_id_q <= link.id;
    end
  end

  always_comb begin
    if (rst_n && link_valid) begin
      assume (links_q < 3'd4 && 32'(link.id.head) == 32'(links_q));
      assume (link.pred_valid == (links_q != '0));
      assume (links_q == '0 || link.pred == last_id_q);
    end
  end
`endif

  // Packets ready to leave: verdict in and predecessor gone. While one is
  // ready, some packet leaves within RELEASE_WAIT_MAX cycles unless the drop
  // output is held off.
  localparam int unsigned RELEASE_WAIT_MAX = 2;

  logic [CELL_W:0] ready_count_q;
  logic [3:0] release_wait_q;
  logic notice_frees;
  logic [CELL_W-1:0] notice_successor;
  logic [CELL_W:0] ready_add;

  assign notice_successor = successor_q[release_notice_id.head];
  assign notice_frees = release_notice_valid && successor_valid_q[release_notice_id.head];

  always_comb begin
    ready_add = '0;
    for (int unsigned source = 0; source <= SLICES; source++) begin
      if (verdict_take[source] && (!waits_q[verdict_id[source].head]
          || (notice_frees && notice_successor == verdict_id[source].head))) begin
        ready_add = ready_add + 1'b1;
      end
    end
    if (notice_frees && verdict_q[notice_successor]) ready_add = ready_add + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_count_q  <= '0;
      release_wait_q <= '0;
    end else begin
      ready_count_q <= ready_count_q + ready_add - (CELL_W + 1)'(release_notice_valid);
      if (ready_count_q == '0 || release_notice_valid || (drop_valid && !drop_ready)) begin
        release_wait_q <= '0;
      end else if (release_wait_q != '1) begin
        release_wait_q <= release_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) a_release_progress : assert (32'(release_wait_q) <= RELEASE_WAIT_MAX);
  end

  // Three packets released after the predecessor they were linked behind,
  // the longest chain of dependent operations over four head cells
  logic [CELLS-1:0] chained_q;
  logic [2:0] chain_releases_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chained_q <= '0;
      chain_releases_q <= '0;
    end else begin
      if (link_take) chained_q[link.id.head] <= pred_alive;
      if (release_notice_valid && chained_q[release_notice_id.head] && chain_releases_q != '1) begin
        chain_releases_q <= chain_releases_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) c_chain_released : cover (chain_releases_q == 3'd3);
  end

  // The same chain with every successor released by its own operation from
  // the hand-off queue. A verdict taken while the predecessor's release is
  // in the pipeline still finds the hand-off record, so only a verdict taken
  // two cycles before the release notice counts.
  logic [CELLS-1:0] verdict_old_q;
  logic [CELLS-1:0] queued_q;
  logic [2:0] queued_releases_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_old_q <= '0;
      queued_q <= '0;
      queued_releases_q <= '0;
    end else begin
      verdict_old_q <= verdict_q;
      if (link_take) verdict_old_q[link.id.head] <= 1'b0;
      if (link_take) queued_q[link.id.head] <= 1'b0;
      if (notice_frees && verdict_old_q[notice_successor]) queued_q[notice_successor] <= 1'b1;
      if (release_notice_valid && queued_q[release_notice_id.head] && queued_releases_q != '1) begin
        queued_releases_q <= queued_releases_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) c_chain_queued : cover (queued_releases_q == 3'd3);
  end

  // Released once, after the predecessor it was linked behind
  always_ff @(posedge clk) begin
    if (rst_n && release_notice_valid) begin
      a_release_linked :
      assert (alive_q[release_notice_id.head]
          && gen_q[release_notice_id.head] == release_notice_id.gen);
      a_release_after_verdict : assert (verdict_q[release_notice_id.head]);
      a_release_in_flow_order : assert (!waits_q[release_notice_id.head]);
    end
  end

endmodule
