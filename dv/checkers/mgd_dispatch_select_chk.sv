// Bound checker of mgd_dispatch_select
module mgd_dispatch_select_chk
  import mgd_pkg::*;
  import mgd_dispatch_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [SLICES-1:0] job_ready,
    input logic [SLICES-1:0] job_taken,
    input logic [SLICES-1:0] slice_done,
    input logic [SLICES-1:0] select_onehot,
    input logic              select_any,
    input logic [LOAD_W-1:0] load         [SLICES],
    input logic [SLICES-1:0] order        [SLICES]
);

  localparam logic [LOAD_W-1:0] LOAD_MAX = '1;

  logic [SLICES-1:0][LOAD_W-1:0] loads;

  always_comb begin
    for (int unsigned k = 0; k < SLICES; k++) begin
      loads[k] = load[k];
    end
  end

  // True when slice k is ready and no ready slice has a smaller load, or an
  // equal load at a lower index. The values come in as arguments, so the
  // assertion sees them sampled.
  function automatic logic least_loaded(input int unsigned k, input logic [SLICES-1:0] ready,
                                        input logic [SLICES-1:0][LOAD_W-1:0] slice_loads);
    logic best;
    best = ready[k];
    for (int unsigned j = 0; j < SLICES; j++) begin
      if (ready[j] && ((slice_loads[j] < slice_loads[k]) ||
                       ((slice_loads[j] == slice_loads[k]) && (j < k)))) begin
        best = 1'b0;
      end
    end
    return best;
  endfunction

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select_onehot));
  a_select_any :
  assert property (@(posedge clk) disable iff (!rst_n) select_any == (job_ready != '0));

  for (genvar k = 0; k < SLICES; k++) begin : g_slice
    for (genvar j = 0; j < SLICES; j++) begin : g_pair
      if (j != k) begin : g_other
        a_order_antisymmetric :
        assert property (@(posedge clk) disable iff (!rst_n) order[k][j] != order[j][k]);
      end
    end
    a_least_loaded :
    assert property (@(posedge clk) disable iff (!rst_n) select_onehot[k] |-> least_loaded(
        k, job_ready, loads
    ));
    a_load_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_taken[k] && !slice_done[k] |-> load[k] != LOAD_MAX);
    a_load_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_done[k] && !job_taken[k] |-> load[k] != '0);
  end

endmodule

bind mgd_dispatch_select mgd_dispatch_select_chk u_select_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_ready(job_ready),
    .job_taken(job_taken),
    .slice_done(slice_done),
    .select_onehot(select_onehot),
    .select_any(select_any),
    .load(load_q),
    .order(before_q)
);
