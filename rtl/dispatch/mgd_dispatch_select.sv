// Least-loaded choice among the slices that can take a job
//
// Each slice's load is its count of packets from job to verdict. A tree of
// compares picks the ready slice with the smallest load, and the left (lower
// index) side wins a tie at every node, so ties go to the lowest index.
module mgd_dispatch_select
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [SLICES-1:0] job_ready,
    input  logic [SLICES-1:0] job_taken,
    input  logic [SLICES-1:0] slice_done,
    output logic [SLICES-1:0] select_onehot,
    output logic              select_any
);

  localparam int unsigned LEAVES = 1 << $clog2(SLICES);
  localparam int unsigned LEVELS = $clog2(LEAVES);
  localparam int unsigned INDEX_W = (LEVELS > 0) ? LEVELS : 1;

  typedef struct packed {
    logic valid;
    logic [LOAD_W-1:0] load;
    logic [INDEX_W-1:0] index;
  } candidate_t;

  logic [LOAD_W-1:0] load_q[SLICES];
  candidate_t tree[LEVELS+1][LEAVES];

  // Outstanding packets per slice
  for (genvar k = 0; k < SLICES; k++) begin : g_load
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_q[k] <= '0;
      end else if (job_taken[k] != slice_done[k]) begin
        load_q[k] <= job_taken[k] ? load_q[k] + 1'b1 : load_q[k] - 1'b1;
      end
    end
  end

  // Compare tree
  always_comb begin
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      tree[0][leaf] = '0;
      if (leaf < SLICES) begin
        tree[0][leaf].valid = job_ready[leaf];
        tree[0][leaf].load  = load_q[leaf];
        tree[0][leaf].index = INDEX_W'(leaf);
      end
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned node = 0; node < LEAVES; node++) begin
        tree[level+1][node] = '0;
        if (node < (LEAVES >> (level + 1))) begin
          if (tree[level][2*node].valid &&
              (!tree[level][2*node+1].valid ||
               (tree[level][2*node].load <= tree[level][2*node+1].load))) begin
            tree[level+1][node] = tree[level][2*node];
          end else begin
            tree[level+1][node] = tree[level][2*node+1];
          end
        end
      end
    end
  end

  always_comb begin
    select_onehot = '0;
    for (int unsigned k = 0; k < SLICES; k++) begin
      if (tree[LEVELS][0].valid && (tree[LEVELS][0].index == INDEX_W'(k))) begin
        select_onehot[k] = 1'b1;
      end
    end
  end

  assign select_any = tree[LEVELS][0].valid;

endmodule
