// Formal environment of the dispatcher's flow order tables
module order_formal
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input logic                       clk,
    input logic                       link_valid,
    input order_link_t                link,
    input logic                       finish_valid,
    input order_finish_t              finish,
    input pkt_id_t                    last_job     [SLICES],
    input logic          [SLICES-1:0] last_job_open,
    input logic                       probe_valid,
    input logic          [CELL_W-1:0] probe_head
);

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic sweep_done;
  logic link_ready;
  logic finish_ready;
  logic append_valid;
  logic [CELL_W-1:0] append_head;
  ready_entry_t append_entry;
  logic [SLICES-1:0] cand_set;
  successor_t cand;
  successor_t probe_successor;

  mgd_dispatch_order u_order (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .link_valid(link_valid),
      .link_ready(link_ready),
      .link(link),
      .finish_valid(finish_valid),
      .finish_ready(finish_ready),
      .finish(finish),
      .append_valid(append_valid),
      .append_head(append_head),
      .append_entry(append_entry),
      .last_job(last_job),
      .last_job_open(last_job_open),
      .cand_set(cand_set),
      .cand(cand),
      .probe_valid(probe_valid),
      .probe_head(probe_head),
      .probe_successor(probe_successor)
  );

  // Packets by head cell: held from link to finish when the flow is
  // tracked, not yet eligible, and waiting on a predecessor held at the link
  logic [CELLS-1:0] held_q;
  logic [CELLS-1:0] pending_q;
  logic [PKT_GEN_W-1:0] gen_q[CELLS];
  logic [CELLS-1:0] waits_q;
  logic [CELLS-1:0] successor_valid_q;
  logic [CELL_W-1:0] successor_q[CELLS];

  logic link_take;
  logic finish_take;
  logic pred_held;
  logic [CELL_W-1:0] finish_successor;

  assign link_take = link_valid && link_ready;
  assign finish_take = finish_valid && finish_ready;
  assign pred_held = link.pred_valid && held_q[link.pred.head]
      && (gen_q[link.pred.head] == link.pred.gen);
  assign finish_successor = successor_q[finish.id.head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      pending_q <= '0;
      waits_q <= '0;
      successor_valid_q <= '0;
    end else begin
      if (append_valid) pending_q[append_head] <= 1'b0;
      if (finish_take) begin
        held_q[finish.id.head] <= 1'b0;
        successor_valid_q[finish.id.head] <= 1'b0;
        if (successor_valid_q[finish.id.head]) begin
          waits_q[finish_successor] <= 1'b0;
          if (finish.taken) pending_q[finish_successor] <= 1'b0;
        end
      end
      if (link_take) begin
        held_q[link.id.head] <= link.entry.tracked;
        pending_q[link.id.head] <= 1'b1;
        gen_q[link.id.head] <= link.id.gen;
        waits_q[link.id.head] <= pred_held;
        successor_valid_q[link.id.head] <= 1'b0;
        if (pred_held) begin
          successor_valid_q[link.pred.head] <= 1'b1;
          successor_q[link.pred.head] <= link.id.head;
        end
      end
    end
  end

  // Flow tracker and slices: a new packet takes a head that is neither held
  // nor still waiting to become eligible, a packet gets one successor, and a
  // packet is finished once, after its predecessor
  always_comb begin
    if (rst_n) begin
      assume (!link_valid || (!held_q[link.id.head] && !pending_q[link.id.head]));
      assume (!link_valid || link.entry.gen == link.id.gen);
      assume (!link_valid || !pred_held || !successor_valid_q[link.pred.head]);
      assume (!finish_valid || (held_q[finish.id.head]
          && gen_q[finish.id.head] == finish.id.gen && !waits_q[finish.id.head]
          && !pending_q[finish.id.head]));
    end else begin
      assume (!link_valid && !finish_valid);
    end
  end

  // Three packets made eligible by the finish of the predecessor they were
  // linked behind, the longest chain of dependent operations over four head cells
  logic [CELLS-1:0] chained_q;
  logic [2:0] chain_appends_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chained_q <= '0;
      chain_appends_q <= '0;
    end else begin
      if (link_take) chained_q[link.id.head] <= pred_held;
      if (append_valid && chained_q[append_head] && chain_appends_q != '1) begin
        chain_appends_q <= chain_appends_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) c_chain_appended : cover (chain_appends_q == 3'd3);
  end

  // A packet becomes eligible once, and only after its predecessor finished
  always_ff @(posedge clk) begin
    if (rst_n && append_valid) begin
      a_append_pending : assert (pending_q[append_head] && gen_q[append_head] == append_entry.gen);
      a_append_in_flow_order : assert (!waits_q[append_head]);
    end
  end

endmodule
