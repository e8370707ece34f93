// Bound checker of mgd_table_manager
module mgd_table_manager_chk
  import mgd_pkg::*;
#(
    parameter int unsigned PENDING_W = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           table_start,
    input logic                           load_busy,
    input logic                           load_done_pulse,
    input logic                           load_error_pulse,
    input logic                           active_epoch,
    input logic         [IMAGE_GEN_W-1:0] image_gen,
    input logic         [     EPOCHS-1:0] slice_epoch_busy[SLICES],
    input logic                           slice_active_epoch[SLICES],
    input logic         [IMAGE_GEN_W-1:0] epoch_image_gen[EPOCHS],
    input logic         [IMAGE_GEN_W-1:0] slice_epoch_image_gen[SLICES][EPOCHS],
    input table_write_t                   table_write,
    input logic         [     SEED_W-1:0] seeds           [EPOCHS][HASHED_DETECTORS][MAX_LEVELS],
    input port_range_t                    port_ranges     [EPOCHS][     PORT_RANGES],
    input logic         [HOST_ADDR_W-1:0] host_araddr,
    input logic         [            7:0] host_arlen,
    input logic         [            2:0] host_arsize,
    input logic         [            1:0] host_arburst,
    input logic                           host_arvalid,
    input logic                           host_arready,
    input logic                           host_rvalid,
    input logic                           host_rready,
    input logic                           host_rlast,
    input logic         [  PENDING_W-1:0] beats_pending_q
);

  logic write_epoch_busy;

  // Burst lengths in request order, to place rlast
  localparam int unsigned BURST_SLOTS = 16;
  logic [8:0] burst_length_q[BURST_SLOTS];
  logic [3:0] burst_head_q;
  logic [3:0] burst_tail_q;
  logic [8:0] burst_beat_q;
  logic last_expected;

  assign last_expected = (burst_beat_q + 1'b1 == burst_length_q[burst_head_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_head_q <= '0;
      burst_tail_q <= '0;
      burst_beat_q <= '0;
    end else begin
      if (host_arvalid && host_arready) begin
        burst_length_q[burst_tail_q] <= 9'(host_arlen) + 9'd1;
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (host_rvalid && host_rready) begin
        if (last_expected) begin
          burst_head_q <= burst_head_q + 1'b1;
          burst_beat_q <= '0;
        end else begin
          burst_beat_q <= burst_beat_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    write_epoch_busy = 1'b0;
    for (int s = 0; s < SLICES; s++) begin
      write_epoch_busy = write_epoch_busy || slice_epoch_busy[s][table_write.epoch];
    end
  end

  // Epochs open to writes, and seed and range registers changed since the last cycle
  logic [EPOCHS-1:0] write_open;
  logic [EPOCHS-1:0] write_open_q;
  logic [EPOCHS-1:0] seeds_changed;
  logic [EPOCHS-1:0] ranges_changed;
  logic [SEED_W-1:0] seeds_q[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
  port_range_t port_ranges_q[EPOCHS][PORT_RANGES];

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      write_open[e] = (active_epoch != 1'(e));
      for (int s = 0; s < SLICES; s++) begin
        if (slice_epoch_busy[s][e] || (slice_active_epoch[s] == 1'(e))) write_open[e] = 1'b0;
      end
      seeds_changed[e] = 1'b0;
      for (int d = 0; d < HASHED_DETECTORS; d++) begin
        for (int l = 0; l < MAX_LEVELS; l++) begin
          if (seeds[e][d][l] != seeds_q[e][d][l]) seeds_changed[e] = 1'b1;
        end
      end
      ranges_changed[e] = 1'b0;
      for (int r = 0; r < PORT_RANGES; r++) begin
        if (port_ranges[e][r] != port_ranges_q[e][r]) ranges_changed[e] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= '0;
    end else begin
      write_open_q <= write_open;
    end
  end

  always_ff @(posedge clk) begin
    seeds_q <= seeds;
    port_ranges_q <= port_ranges;
  end

  // Controls known
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        load_busy,
        load_done_pulse,
        load_error_pulse,
        active_epoch,
        table_write.valid,
        host_arvalid,
        host_rready
      }
  ));
  a_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(table_start));

  // Read address channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_arvalid && !host_arready |=> host_arvalid && $stable(
      host_araddr
  ) && $stable(
      host_arlen
  ));
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_arvalid |-> host_arlen < 8'd16 && host_arsize == 3'd4 && host_arburst == 2'd1
          && host_araddr[3:0] == 4'd0);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_arvalid |-> 32'(host_araddr[11:4]) + 32'(host_arlen) < 256);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rvalid && host_rready |-> beats_pending_q != '0);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rvalid && host_rready |-> host_rlast == last_expected);

  // Broadcast only into an epoch no packet uses
  a_write_idle_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_write.valid |-> table_write.epoch != active_epoch && !write_epoch_busy);
  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    a_seed_idle_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) seeds_changed[e] |-> write_open_q[e]);
    a_range_idle_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) ranges_changed[e] |-> write_open_q[e]);
  end

  // A switch goes to the epoch just loaded, which no packet held in the cycle before
  a_switch_idle_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      active_epoch
  ) |-> write_open_q[active_epoch]);
  a_write_during_load :
  assert property (@(posedge clk) disable iff (!rst_n) table_write.valid |-> load_busy);

  // Epoch switch only with a good load
  a_switch_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      active_epoch
  ) |-> load_done_pulse && image_gen == $past(
      image_gen
  ) + 1'b1);
  a_gen_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(image_gen) |-> load_done_pulse);
  a_done_switches :
  assert property (@(posedge clk) disable iff (!rst_n) load_done_pulse |-> $changed(active_epoch));
  a_pulses_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_done_pulse && load_error_pulse));
  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) load_done_pulse |=> !load_done_pulse);
  a_error_single :
  assert property (@(posedge clk) disable iff (!rst_n) load_error_pulse |=> !load_error_pulse);

  // Test plan cover points
  c_image_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) load_error_pulse);
  c_load_while_scanning :
  cover property (@(posedge clk) disable iff (!rst_n) load_busy && slice_epoch_busy[0][active_epoch]);

  // Each slice's copy of the epoch state is the manager's of the cycle before
  logic active_epoch_q;
  logic [IMAGE_GEN_W-1:0] epoch_image_gen_q[EPOCHS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_epoch_q <= 1'b0;
      epoch_image_gen_q <= '{default: '0};
    end else begin
      active_epoch_q <= active_epoch;
      epoch_image_gen_q <= epoch_image_gen;
    end
  end

  for (genvar s = 0; s < SLICES; s++) begin : g_slice_copy
    a_slice_epoch_copy :
    assert property (@(posedge clk) disable iff (!rst_n) slice_active_epoch[s] == active_epoch_q);
    for (genvar e = 0; e < EPOCHS; e++) begin : g_gen
      a_slice_gen_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          slice_epoch_image_gen[s][e] == epoch_image_gen_q[e]);
    end
  end

endmodule

bind mgd_table_manager mgd_table_manager_chk #(
    .PENDING_W(PENDING_W)
) u_table_manager_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .table_start     (table_start),
    .load_busy       (load_busy),
    .load_done_pulse (load_done_pulse),
    .load_error_pulse(load_error_pulse),
    .active_epoch    (active_epoch),
    .image_gen       (image_gen),
    .slice_epoch_busy(slice_epoch_busy),
    .slice_active_epoch(slice_active_epoch),
    .epoch_image_gen(epoch_image_gen),
    .slice_epoch_image_gen(slice_epoch_image_gen),
    .table_write     (table_write),
    .seeds           (seeds),
    .port_ranges     (port_ranges),
    .host_araddr     (host_araddr),
    .host_arlen      (host_arlen),
    .host_arsize     (host_arsize),
    .host_arburst    (host_arburst),
    .host_arvalid    (host_arvalid),
    .host_arready    (host_arready),
    .host_rvalid     (host_rvalid),
    .host_rready     (host_rready),
    .host_rlast      (host_rlast),
    .beats_pending_q (beats_pending_q)
);
