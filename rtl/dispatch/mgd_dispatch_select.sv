// Least-loaded choice among the slices that can take a job
//
// Each slice's load is its count of packets from job to verdict. The load
// order of every pair of slices is compared a cycle ahead, from the loads
// the counts take next, and kept in registers, so the choice compares no
// counts. A ready slice wins when it goes before every other ready slice,
// and a tie goes to the lower index.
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

  logic [LOAD_W-1:0] load_q[SLICES];
  logic [LOAD_W-1:0] load_next[SLICES];
  logic [SLICES-1:0] before_q[SLICES];

  // Outstanding packets per slice
  for (genvar k = 0; k < SLICES; k++) begin : g_load
    always_comb begin
      load_next[k] = load_q[k];
      if (job_taken[k] && !slice_done[k]) begin
        load_next[k] = load_q[k] + 1'b1;
      end else if (slice_done[k] && !job_taken[k]) begin
        load_next[k] = load_q[k] - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_q[k] <= '0;
      end else begin
        load_q[k] <= load_next[k];
      end
    end
  end

  // Pair order: before_q[k][j] is set when slice k goes before slice j
  for (genvar k = 0; k < SLICES; k++) begin : g_order
    for (genvar j = 0; j < SLICES; j++) begin : g_pair
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          before_q[k][j] <= (k <= j);
        end else if (k < j) begin
          before_q[k][j] <= load_next[k] <= load_next[j];
        end else if (k > j) begin
          before_q[k][j] <= load_next[k] < load_next[j];
        end else begin
          before_q[k][j] <= 1'b1;
        end
      end
    end
  end

  // Choice
  always_comb begin
    for (int unsigned k = 0; k < SLICES; k++) begin
      select_onehot[k] = job_ready[k] && ((before_q[k] | ~job_ready) == '1);
    end
  end

  assign select_any = |job_ready;

endmodule
