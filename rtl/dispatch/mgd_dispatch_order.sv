// Per-flow order of the dispatcher
//
// A flow's ready list is the chain of its packets, linked from each packet to
// the next through a successor table indexed by head cell. A packet whose
// predecessor is no longer held goes onto the ready list at once. Otherwise
// it waits in the chain until the predecessor finishes (verdict taken and
// carry acknowledged), and that finish moves it onto the ready list unless a
// slice has already continued the flow with it. Links and finishes pass one
// at a time through a read-modify-write pipeline, as in the release
// scheduler, so a link never misses a finish of its predecessor.
module mgd_dispatch_order
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       sweep_done,
    output logic                       sweep_done_next,
    // links of arriving packets
    input  logic                       link_valid,
    output logic                       link_ready,
    input  order_link_t                link,
    // finishes of packets with a flow
    input  logic                       finish_valid,
    output logic                       finish_ready,
    input  order_finish_t              finish,
    // packets that become eligible
    output logic                       append_valid,
    output logic          [CELL_W-1:0] append_head,
    output ready_entry_t               append_entry,
    // continuation of the flow each slice scanned last
    input  pkt_id_t                    last_job       [SLICES],
    input  logic          [SLICES-1:0] last_job_open,
    output logic          [SLICES-1:0] cand_set,
    output successor_t                 cand,
    // successor of a packet that has just been given to a slice
    input  logic                       probe_valid,
    input  logic          [CELL_W-1:0] probe_head,
    output successor_t                 probe_successor
);

  typedef enum logic {
    OP_LINK   = 1'b0,
    OP_FINISH = 1'b1
  } op_kind_e;

  typedef struct packed {
    logic [PKT_GEN_W-1:0] gen;
    logic held;
  } entry_t;

  typedef struct packed {
    op_kind_e kind;
    pkt_id_t id;
    pkt_id_t pred;
    logic pred_valid;
    ready_entry_t entry;
    logic taken;
  } op_t;

  // Reset sweep
  logic sweep_done_q;
  logic [CELL_W-1:0] sweep_index_q;

  // Operation choice
  logic prefer_finish_q;
  logic take_link;
  logic take_finish;
  logic take_any;
  op_t op_s0;
  logic [CELL_W-1:0] read_head_s0;

  // Pipeline
  logic op_valid_s1;
  op_t op_s1;
  logic [CELL_W-1:0] read_head_s1;
  entry_t entry_read_s1;
  successor_t successor_read_s1;
  entry_t entry_s1;
  successor_t successor_s1;
  logic pred_held_s1;
  logic entry_write_en;
  logic [CELL_W-1:0] entry_write_head;
  entry_t entry_write_data;
  logic successor_write_en;
  logic [CELL_W-1:0] successor_write_head;
  successor_t successor_write_data;
  logic entry_bypass_q;
  logic [CELL_W-1:0] entry_bypass_head_q;
  entry_t entry_bypass_data_q;
  logic successor_bypass_q;
  logic [CELL_W-1:0] successor_bypass_head_q;
  successor_t successor_bypass_data_q;

  // Probe
  successor_t probe_read;
  logic probe_bypass_q;
  successor_t probe_bypass_data_q;

  // Sweep of both tables after reset, one head a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_done_q  <= 1'b0;
      sweep_index_q <= '0;
    end else if (!sweep_done_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == CELL_W'(CELLS - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  assign sweep_done = sweep_done_q;
  assign sweep_done_next = sweep_done_q || (sweep_index_q == CELL_W'(CELLS - 1));

  // Operation choice: links first, except in the cycle after a link, when a
  // waiting finish goes first. The ready of each input depends on the other
  // input's valid only, never on its own.
  assign link_ready = sweep_done_q && (!finish_valid || !prefer_finish_q);
  assign finish_ready = sweep_done_q && (!link_valid || prefer_finish_q);
  assign take_link = link_valid && link_ready;
  assign take_finish = finish_valid && finish_ready;
  assign take_any = take_link || take_finish;

  always_comb begin
    op_s0 = '0;
    if (take_finish) begin
      op_s0.kind  = OP_FINISH;
      op_s0.id    = finish.id;
      op_s0.taken = finish.taken;
    end else begin
      op_s0.kind = OP_LINK;
      op_s0.id = link.id;
      // A link without a predecessor reads its tables at cell 0 and ignores
      // the words, so that the RAMs are never read at an unknown address
      op_s0.pred = link.pred_valid ? link.pred : '0;
      op_s0.pred_valid = link.pred_valid;
      op_s0.entry = link.entry;
    end
  end

  assign read_head_s0 = (op_s0.kind == OP_LINK) ? op_s0.pred.head : op_s0.id.head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_finish_q <= 1'b0;
      op_valid_s1 <= 1'b0;
    end else begin
      prefer_finish_q <= take_link;
      op_valid_s1 <= take_any;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s1 <= '0;
    end else if (take_any) begin
      op_s1 <= op_s0;
    end
  end

  // Held flag and successor of every head cell
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(entry_t))
  ) u_entry_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(take_any),
      .read_addr(read_head_s0),
      .read_data(entry_read_s1),
      .write_en(entry_write_en),
      .write_addr(entry_write_head),
      .write_data(entry_write_data)
  );

  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(successor_t))
  ) u_successor_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(take_any),
      .read_addr(read_head_s0),
      .read_data(successor_read_s1),
      .write_en(successor_write_en),
      .write_addr(successor_write_head),
      .write_data(successor_write_data)
  );

  // Second copy of the successor table for probes, written alike
  mgd_ram_1r1w #(
      .DEPTH(CELLS),
      .WIDTH($bits(successor_t))
  ) u_probe_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_en(probe_valid),
      .read_addr(probe_head),
      .read_data(probe_read),
      .write_en(successor_write_en),
      .write_addr(successor_write_head),
      .write_data(successor_write_data)
  );

  // Forwarding of the last cycle's writes, since a read in the cycle of a
  // write to the same head returns the old value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_bypass_q <= 1'b0;
      successor_bypass_q <= 1'b0;
      probe_bypass_q <= 1'b0;
    end else begin
      entry_bypass_q <= entry_write_en;
      successor_bypass_q <= successor_write_en;
      probe_bypass_q <= probe_valid && successor_write_en && (successor_write_head == probe_head);
    end
  end

  always_ff @(posedge clk) begin
    if (entry_write_en) begin
      entry_bypass_head_q <= entry_write_head;
      entry_bypass_data_q <= entry_write_data;
    end
    if (successor_write_en) begin
      successor_bypass_head_q <= successor_write_head;
      successor_bypass_data_q <= successor_write_data;
      probe_bypass_data_q <= successor_write_data;
    end
  end

  assign read_head_s1 = (op_s1.kind == OP_LINK) ? op_s1.pred.head : op_s1.id.head;
  assign entry_s1 = (entry_bypass_q && (entry_bypass_head_q == read_head_s1))
      ? entry_bypass_data_q : entry_read_s1;
  assign successor_s1 = (successor_bypass_q && (successor_bypass_head_q == read_head_s1))
      ? successor_bypass_data_q : successor_read_s1;
  assign probe_successor = probe_bypass_q ? probe_bypass_data_q : probe_read;

  assign pred_held_s1 = op_s1.pred_valid && entry_s1.held && (entry_s1.gen == op_s1.pred.gen);

  // Operation
  always_comb begin
    entry_write_en = 1'b0;
    entry_write_head = op_s1.id.head;
    entry_write_data = '0;
    successor_write_en = 1'b0;
    successor_write_head = op_s1.id.head;
    successor_write_data = '0;
    append_valid = 1'b0;
    append_head = op_s1.id.head;
    append_entry = op_s1.entry;
    append_entry.gen = op_s1.id.gen;
    cand_set = '0;
    cand = '0;

    if (!sweep_done_q) begin
      entry_write_en = 1'b1;
      entry_write_head = sweep_index_q;
      successor_write_en = 1'b1;
      successor_write_head = sweep_index_q;
    end else if (op_valid_s1) begin
      unique case (op_s1.kind)
        // A packet with a flow is held until its finish. One that waits is
        // offered to the slice that has its predecessor as last job.
        OP_LINK: begin
          entry_write_en = op_s1.entry.tracked;
          entry_write_data.gen = op_s1.id.gen;
          entry_write_data.held = 1'b1;
          if (pred_held_s1) begin
            successor_write_en = 1'b1;
            successor_write_head = op_s1.pred.head;
            successor_write_data.valid = 1'b1;
            successor_write_data.head = op_s1.id.head;
            successor_write_data.entry = append_entry;
            cand.valid = 1'b1;
            cand.head = op_s1.id.head;
            cand.entry = append_entry;
            for (int unsigned slice = 0; slice < SLICES; slice++) begin
              cand_set[slice] = op_s1.entry.scan && last_job_open[slice]
                  && (last_job[slice] == op_s1.pred);
            end
          end else begin
            append_valid = 1'b1;
          end
        end
        default: begin
          entry_write_en = 1'b1;
          entry_write_data.gen = op_s1.id.gen;
          successor_write_en = 1'b1;
          if (successor_s1.valid && !op_s1.taken) begin
            append_valid = 1'b1;
            append_head  = successor_s1.head;
            append_entry = successor_s1.entry;
          end
        end
      endcase
    end
  end

endmodule
