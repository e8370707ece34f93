// Formal environment of the packet buffer's urgent reads, with the writer
module urgent_formal
  import mgd_pkg::*;
(
    input logic              clk,
    input logic              ingress_tvalid,
    input logic              ingress_tlast,
    input logic              admit_enable,
    input logic [SLICES-1:0] read_valid,
    input logic [SLICES-1:0] read_urgent,
    input logic [CELL_W-1:0] read_cell        [SLICES],
    input logic              egress_read_valid,
    input logic [CELL_W-1:0] egress_read_cell,
    input logic              egress_link_valid,
    input logic [CELL_W-1:0] egress_link_cell,
    input logic              egress_free_valid,
    input logic [CELL_W-1:0] egress_free_head,
    input logic              drop_free_valid,
    input logic [CELL_W-1:0] drop_free_head
);

  // An urgent engine read is served within this many cycles of waiting
  localparam int unsigned URGENT_WAIT_MAX = 11;

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic ingress_tready;
  logic ingress_beat_valid;
  pkt_id_t ingress_id;
  logic [CELL_W:0] cells_used;
  logic [SLICES-1:0] read_ready;
  logic [SLICES-1:0] read_data_valid;
  logic [DATA_W-1:0] read_data[SLICES];
  logic [CELL_W-1:0] read_data_next[SLICES];
  logic egress_read_ready;
  logic egress_data_valid;
  logic [DATA_W-1:0] egress_data;
  logic [CELL_W-1:0] egress_data_next;
  logic [CELL_W-1:0] egress_link_next;
  logic egress_free_ready;
  logic drop_free_ready;

  mgd_packet_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_tvalid(ingress_tvalid),
      .ingress_tready(ingress_tready),
      .ingress_tdata('0),
      .ingress_tkeep('0),
      .ingress_tlast(ingress_tlast),
      .ingress_tuser('0),
      .admit_enable(admit_enable),
      .ingress_beat_valid(ingress_beat_valid),
      .ingress_id(ingress_id),
      .cells_used(cells_used),
      .read_valid(read_valid),
      .read_urgent(read_urgent),
      .read_cell(read_cell),
      .read_ready(read_ready),
      .read_data_valid(read_data_valid),
      .read_data(read_data),
      .read_data_next(read_data_next),
      .egress_read_valid(egress_read_valid),
      .egress_read_cell(egress_read_cell),
      .egress_read_ready(egress_read_ready),
      .egress_data_valid(egress_data_valid),
      .egress_data(egress_data),
      .egress_data_next(egress_data_next),
      .egress_link_valid(egress_link_valid),
      .egress_link_cell(egress_link_cell),
      .egress_link_next(egress_link_next),
      .egress_free_valid(egress_free_valid),
      .egress_free_ready(egress_free_ready),
      .egress_free_head(egress_free_head),
      .drop_free_valid(drop_free_valid),
      .drop_free_ready(drop_free_ready),
      .drop_free_head(drop_free_head)
  );

  // Engines and egress: a read that is not granted stays on its cell
  logic [SLICES-1:0] read_stall_q;
  logic [CELL_W-1:0] read_cell_q[SLICES];
  logic egress_stall_q;
  logic [CELL_W-1:0] egress_cell_q;
  logic [7:0] urgent_wait_q[SLICES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stall_q   <= '0;
      egress_stall_q <= 1'b0;
    end else begin
      read_stall_q   <= read_valid & ~read_ready;
      egress_stall_q <= egress_read_valid && !egress_read_ready;
    end
  end

  always_ff @(posedge clk) begin
    read_cell_q   <= read_cell;
    egress_cell_q <= egress_read_cell;
  end

  // Reads start once the arbiter grants, a cycle after reset, as engines
  // and egress need a job first
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= 1'b1;
  end

  always_comb begin
    if (!open_q) assume (read_valid == '0 && !egress_read_valid);
    if (rst_n) begin
      for (int unsigned slice = 0; slice < SLICES; slice++) begin
        if (read_stall_q[slice]) begin
          assume (read_valid[slice] && read_cell[slice] == read_cell_q[slice]);
        end
      end
      if (egress_stall_q) assume (egress_read_valid && egress_read_cell == egress_cell_q);
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        urgent_wait_q[slice] <= '0;
      end else if (read_valid[slice] && read_urgent[slice] && !read_ready[slice]) begin
        if (urgent_wait_q[slice] != '1) urgent_wait_q[slice] <= urgent_wait_q[slice] + 1'b1;
      end else begin
        urgent_wait_q[slice] <= '0;
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && read_valid[slice] && read_urgent[slice]) begin
        a_urgent_wait_bound : assert (32'(urgent_wait_q[slice]) <= URGENT_WAIT_MAX);
      end
    end
  end

endmodule

// Free lists, cut by the .sby script: a list loses its offered cell only to
// a take, and then offers its spare. Cells come back at any time.
module urgent_list_formal
  import mgd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [BANKS-1:0] list_writer_kept,
    input logic [BANKS-1:0] list_writer_spare,
    input logic [BANKS-1:0] writer_list_take
);

  logic [BANKS-1:0] kept_next_q;
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      kept_next_q <= '0;
    end else begin
      started_q <= 1'b1;
      kept_next_q <= (list_writer_kept & ~writer_list_take) | (list_writer_spare & writer_list_take);
    end
  end

  always_comb begin
    if (rst_n && started_q) assume ((list_writer_kept & kept_next_q) == kept_next_q);
    if (!started_q) assume (list_writer_kept == '0);
  end

`ifdef URGENT_BANKS_KEPT
  // At least this many lists offer a cell at every take
  logic [BANK_W:0] kept_count;

  always_comb begin
    kept_count = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      kept_count += (BANK_W + 1)'(list_writer_kept[bank]);
    end
    if (rst_n && started_q && writer_list_take != '0) begin
      assume (32'(kept_count) >= `URGENT_BANKS_KEPT);
    end
  end
`endif

endmodule

bind mgd_packet_buffer urgent_list_formal u_urgent_list_formal (
    .clk              (clk),
    .rst_n            (rst_n),
    .list_writer_kept (list_writer_kept),
    .list_writer_spare(list_writer_spare),
    .writer_list_take (writer_list_take)
);
