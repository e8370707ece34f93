// Reduction tree of one scan cycle's event groups, one tree level per stage.
// Each node keeps its left child's events ahead of its right child's, so the
// root holds the cycle's first qualifying events in scan order, its strongest
// qualifying event (the earliest among equals) and both event counts.
module mgd_verdict_tree
  import mgd_pkg::*;
  import mgd_verdict_pkg::*;
#(
    parameter  int unsigned LEAVES  = 16,
    parameter  int unsigned COUNT_W = 7,
    localparam int unsigned LEVELS  = $clog2(LEAVES)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      leaf_valid,
    input  event_list_t               leaf_list       [LEAVES],
    input  candidate_t                leaf_best       [LEAVES],
    input  logic        [COUNT_W-1:0] leaf_occurrences[LEAVES],
    input  logic        [COUNT_W-1:0] leaf_qualifying [LEAVES],
    output logic                      root_valid,
    output event_list_t               root_list,
    output candidate_t                root_best,
    output logic        [COUNT_W-1:0] root_occurrences,
    output logic        [COUNT_W-1:0] root_qualifying
);

  if (LEAVES < 2 || (1 << LEVELS) != LEAVES) begin : g_leaves_check
    $error("mgd_verdict_tree needs a power of two of at least two leaves");
  end

  localparam int unsigned NODES = 2 * LEAVES - 1;

  // Heap order: node n has children 2n+1 and 2n+2, leaves last
  event_list_t node_list[NODES];
  candidate_t node_best[NODES];
  logic [COUNT_W-1:0] node_occurrences[NODES];
  logic [COUNT_W-1:0] node_qualifying[NODES];
  logic [LEVELS:0] depth_valid;

  for (genvar n = 0; n < LEAVES; n++) begin : g_leaf
    assign node_list[LEAVES-1+n]        = leaf_list[n];
    assign node_best[LEAVES-1+n]        = leaf_best[n];
    assign node_occurrences[LEAVES-1+n] = leaf_occurrences[n];
    assign node_qualifying[LEAVES-1+n]  = leaf_qualifying[n];
  end

  // Stage valids, index is the tree depth
  assign depth_valid[LEVELS] = leaf_valid;

  for (genvar d = 0; d < LEVELS; d++) begin : g_depth_valid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        depth_valid[d] <= 1'b0;
      end else begin
        depth_valid[d] <= depth_valid[d+1];
      end
    end
  end

  for (genvar n = 0; n < LEAVES - 1; n++) begin : g_node
    localparam int unsigned DEPTH = $clog2(n + 2) - 1;

    always_ff @(posedge clk) begin
      if (depth_valid[DEPTH+1]) begin
        node_list[n]        <= append(node_list[2*n+1], node_list[2*n+2]);
        node_best[n]        <= stronger(node_best[2*n+1], node_best[2*n+2]);
        node_occurrences[n] <= node_occurrences[2*n+1] + node_occurrences[2*n+2];
        node_qualifying[n]  <= node_qualifying[2*n+1] + node_qualifying[2*n+2];
      end
    end
  end

  assign root_valid       = depth_valid[0];
  assign root_list        = node_list[0];
  assign root_best        = node_best[0];
  assign root_occurrences = node_occurrences[0];
  assign root_qualifying  = node_qualifying[0];

endmodule
