// Formal environment of the table manager with one engine slice
module epoch_formal
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input logic                        clk,
    input logic      [HOST_ADDR_W-1:0] table_addr,
    input logic      [           31:0] table_len,
    input logic                        table_start,
    input logic                        host_arready,
    input logic      [HOST_DATA_W-1:0] host_rdata,
    input logic      [            1:0] host_rresp,
    input logic                        host_rlast,
    input logic                        host_rvalid,
    input logic                        job_valid,
    input scan_job_t                   job,
    input logic                        buffer_read_ready,
    input logic                        buffer_data_valid,
    input logic      [     DATA_W-1:0] buffer_data,
    input logic      [     CELL_W-1:0] buffer_data_next,
    input logic                        verdict_ready
);

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Table manager
  logic load_busy;
  logic [3:0] load_result;
  logic load_done_pulse;
  logic load_error_pulse;
  logic active_epoch;
  logic image_valid;
  logic [EPOCHS-1:0] epoch_image_valid;
  logic [IMAGE_GEN_W-1:0] image_gen;
  logic [IMAGE_GEN_W-1:0] epoch_image_gen[EPOCHS];
  logic [EPOCHS-1:0] slice_epoch_busy[SLICES];
  logic slice_active_epoch[SLICES];
  logic [IMAGE_GEN_W-1:0] slice_epoch_image_gen[SLICES][EPOCHS];
  table_write_t table_write;
  logic [SEED_W-1:0] seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
  port_range_t port_ranges[EPOCHS][PORT_RANGES];
  logic [HOST_ID_W-1:0] host_arid;
  logic [HOST_ADDR_W-1:0] host_araddr;
  logic [7:0] host_arlen;
  logic [2:0] host_arsize;
  logic [1:0] host_arburst;
  logic host_arvalid;
  logic host_rready;

  mgd_table_manager u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_addr       (table_addr),
      .table_len        (table_len),
      .table_start      (table_start),
      .load_busy        (load_busy),
      .load_result      (load_result),
      .load_done_pulse  (load_done_pulse),
      .load_error_pulse (load_error_pulse),
      .active_epoch     (active_epoch),
      .image_valid      (image_valid),
      .epoch_image_valid(epoch_image_valid),
      .image_gen        (image_gen),
      .epoch_image_gen  (epoch_image_gen),
      .slice_epoch_busy (slice_epoch_busy),
      .slice_active_epoch(slice_active_epoch),
      .slice_epoch_image_gen(slice_epoch_image_gen),
      .table_write      (table_write),
      .seeds            (seeds),
      .port_ranges      (port_ranges),
      .host_arid        (host_arid),
      .host_araddr      (host_araddr),
      .host_arlen       (host_arlen),
      .host_arsize      (host_arsize),
      .host_arburst     (host_arburst),
      .host_arvalid     (host_arvalid),
      .host_arready     (host_arready),
      .host_rid         ('0),
      .host_rdata       (host_rdata),
      .host_rresp       (host_rresp),
      .host_rlast       (host_rlast),
      .host_rvalid      (host_rvalid),
      .host_rready      (host_rready)
  );

  // Engine slice, with its lanes, resolver and verdict unit cut by the .sby script
  logic job_ready;
  logic job_credit;
  logic buffer_read_valid;
  logic [CELL_W-1:0] buffer_read_cell;
  logic buffer_read_urgent;
  logic verdict_valid;
  verdict_t verdict;
  logic carry_valid;
  pkt_id_t carry_id;
  job_tag_t carry_tag;
  carry_t carry;
  logic carry_mismatch_pulse;
  logic scan_done_pulse;
  logic [15:0] scan_overhead;
  logic verdict_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] verdict_unrecorded;

  mgd_engine_slice u_slice (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid               (job_valid),
      .job_ready               (job_ready),
      .job_credit              (job_credit),
      .job                     (job),
      .active_epoch            (slice_active_epoch[0]),
      .epoch_image_gen         (slice_epoch_image_gen[0]),
      .epoch_busy              (slice_epoch_busy[0]),
      .table_write             (table_write),
      .seeds                   (seeds),
      .port_ranges             (port_ranges),
      .buffer_read_valid       (buffer_read_valid),
      .buffer_read_cell        (buffer_read_cell),
      .buffer_read_urgent      (buffer_read_urgent),
      .buffer_read_ready       (buffer_read_ready),
      .buffer_data_valid       (buffer_data_valid),
      .buffer_data             (buffer_data),
      .buffer_data_next        (buffer_data_next),
      .verdict_valid           (verdict_valid),
      .verdict_ready           (verdict_ready),
      .verdict                 (verdict),
      .carry_valid             (carry_valid),
      .carry_id                (carry_id),
      .carry_tag               (carry_tag),
      .carry                   (carry),
      .carry_mismatch_pulse    (carry_mismatch_pulse),
      .scan_done_pulse         (scan_done_pulse),
      .scan_overhead           (scan_overhead),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded      (verdict_unrecorded)
  );

  // Writes into each epoch: the broadcast bus, and the first seed slot and
  // port range, whose write enables share their epoch term with every other
  // slot. An epoch is open while neither the manager nor the slice's copy
  // has it active and the slice holds no packet of it.
  logic [EPOCHS-1:0] write_open;
  logic [EPOCHS-1:0] write_open_q;
  logic [SEED_W-1:0] seed_q[EPOCHS];
  port_range_t range_q[EPOCHS];
  logic active_epoch_q;

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      write_open[e] = (active_epoch != 1'(e)) && (slice_active_epoch[0] != 1'(e))
          && !slice_epoch_busy[0][e];
    end
  end

  always_ff @(posedge clk) begin
    write_open_q   <= write_open;
    active_epoch_q <= active_epoch;
    for (int e = 0; e < EPOCHS; e++) begin
      seed_q[e]  <= seeds[e][0][0];
      range_q[e] <= port_ranges[e][0];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_write_idle_epoch : assert (!table_write.valid || write_open[table_write.epoch]);
      // A switch goes only to the epoch just loaded, which no packet holds
      a_switch_idle_epoch : assert (active_epoch == active_epoch_q || write_open_q[active_epoch]);
    end
  end

  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_seed_idle_epoch : assert (seed_q[e] == seeds[e][0][0] || write_open_q[e]);
        a_range_idle_epoch : assert (range_q[e] == port_ranges[e][0] || write_open_q[e]);
      end
    end
  end

endmodule

// Formal environment of one engine slice alone, with the active epoch free
module slice_epoch_formal
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input logic                           clk,
    input logic                           active_epoch,
    input logic         [IMAGE_GEN_W-1:0] epoch_image_gen  [EPOCHS],
    input table_write_t                   table_write,
    input logic         [     SEED_W-1:0] seeds            [EPOCHS][HASHED_DETECTORS][MAX_LEVELS],
    input port_range_t                    port_ranges      [EPOCHS][     PORT_RANGES],
    input logic                           job_valid,
    input scan_job_t                      job,
    input logic                           buffer_read_ready,
    input logic                           buffer_data_valid,
    input logic         [     DATA_W-1:0] buffer_data,
    input logic         [     CELL_W-1:0] buffer_data_next,
    input logic                           verdict_ready
);

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic [EPOCHS-1:0] epoch_busy;
  logic job_ready;
  logic job_credit;
  logic buffer_read_valid;
  logic [CELL_W-1:0] buffer_read_cell;
  logic buffer_read_urgent;
  logic verdict_valid;
  verdict_t verdict;
  logic carry_valid;
  pkt_id_t carry_id;
  job_tag_t carry_tag;
  carry_t carry;
  logic carry_mismatch_pulse;
  logic scan_done_pulse;
  logic [15:0] scan_overhead;
  logic verdict_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] verdict_unrecorded;

  mgd_engine_slice u_slice (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_valid               (job_valid),
      .job_ready               (job_ready),
      .job_credit              (job_credit),
      .job                     (job),
      .active_epoch            (active_epoch),
      .epoch_image_gen         (epoch_image_gen),
      .epoch_busy              (epoch_busy),
      .table_write             (table_write),
      .seeds                   (seeds),
      .port_ranges             (port_ranges),
      .buffer_read_valid       (buffer_read_valid),
      .buffer_read_cell        (buffer_read_cell),
      .buffer_read_urgent      (buffer_read_urgent),
      .buffer_read_ready       (buffer_read_ready),
      .buffer_data_valid       (buffer_data_valid),
      .buffer_data             (buffer_data),
      .buffer_data_next        (buffer_data_next),
      .verdict_valid           (verdict_valid),
      .verdict_ready           (verdict_ready),
      .verdict                 (verdict),
      .carry_valid             (carry_valid),
      .carry_id                (carry_id),
      .carry_tag               (carry_tag),
      .carry                   (carry),
      .carry_mismatch_pulse    (carry_mismatch_pulse),
      .scan_done_pulse         (scan_done_pulse),
      .scan_overhead           (scan_overhead),
      .verdict_unrecorded_valid(verdict_unrecorded_valid),
      .verdict_unrecorded      (verdict_unrecorded)
  );

endmodule

// Packets of the slice by head cell: taken and not yet given a verdict, the
// epoch stamped at the take, and whether their last window has passed
module epoch_slice_formal
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_valid,
    input scan_job_t                  job,
    input logic                       job_take,
    input logic                       active_epoch,
    input scan_meta_t                 window_meta,
    input scan_context_t              window_context,
    input logic                       verdict_valid,
    input logic                       verdict_ready,
    input verdict_t                   verdict,
    input logic          [EPOCHS-1:0] epoch_busy
);

  logic [CELLS-1:0] in_flight_q;
  logic [CELLS-1:0] stamp_q;
  logic [CELLS-1:0] scanned_q;
  logic [PKT_GEN_W-1:0] gen_q[CELLS];
  logic scanning_q;
  logic [CELL_W-1:0] scanning_head_q;
  logic [CELL_W-1:0] window_head;
  logic verdict_pop;

  assign window_head = window_meta.first ? window_context.packet.id.head : scanning_head_q;
  assign verdict_pop = verdict_valid && verdict_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      scanned_q   <= '0;
      scanning_q  <= 1'b0;
    end else begin
      if (window_meta.valid) begin
        scanning_q <= !window_meta.last;
        scanning_head_q <= window_head;
        if (window_meta.last) scanned_q[window_head] <= 1'b1;
      end
      if (verdict_pop) in_flight_q[verdict.id.head] <= 1'b0;
      if (job_take) begin
        in_flight_q[job.id.head] <= 1'b1;
        scanned_q[job.id.head] <= 1'b0;
        stamp_q[job.id.head] <= active_epoch;
        gen_q[job.id.head] <= job.id.gen;
      end
    end
  end

  // Dispatcher: a job names a head cell with no packet in the slice. Cut
  // stages: a verdict leaves once, after the packet's last window, and
  // carries the epoch of its packet's windows.
  always_comb begin
    if (rst_n) begin
      assume (!job_valid || !in_flight_q[job.id.head]);
      if (verdict_pop) begin
        assume (in_flight_q[verdict.id.head] && gen_q[verdict.id.head] == verdict.id.gen);
        assume (scanned_q[verdict.id.head]);
        assume (verdict.epoch == stamp_q[verdict.id.head]);
        assume (!job_take || job.id.head != verdict.id.head);
      end
    end
  end

  // Every window, and so every detector lookup it starts, uses the epoch
  // stamped on its packet at the take
  always_ff @(posedge clk) begin
    if (rst_n && window_meta.valid) begin
      a_window_in_flight : assert (in_flight_q[window_head] && !scanned_q[window_head]);
      a_window_first : assert (window_meta.first || scanning_q);
      a_window_epoch : assert (window_meta.epoch == stamp_q[window_head]);
      a_context_epoch :
      assert (!window_meta.first || window_context.packet.epoch == stamp_q[window_head]);
    end
  end

  // A packet scanned and given its verdict while a packet of the other epoch is in the slice
  logic other_epoch_held;

  always_comb begin
    other_epoch_held = 1'b0;
    for (int unsigned head = 0; head < CELLS; head++) begin
      if (in_flight_q[head] && stamp_q[head] != verdict.epoch) other_epoch_held = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) c_verdict_beside_other_epoch : cover (verdict_pop && other_epoch_held);
  end

  // An epoch stamped on a packet in flight counts as busy
  for (genvar head = 0; head < CELLS; head++) begin : g_head
    always_ff @(posedge clk) begin
      if (rst_n) a_busy_covers : assert (!in_flight_q[head] || epoch_busy[stamp_q[head]]);
    end
  end

endmodule

bind mgd_engine_slice epoch_slice_formal u_epoch_slice_formal (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job_valid),
    .job           (job),
    .job_take      (job_valid && job_ready),
    .active_epoch  (active_epoch),
    .window_meta   (window_meta),
    .window_context(window_context),
    .verdict_valid (verdict_valid),
    .verdict_ready (verdict_ready),
    .verdict       (verdict),
    .epoch_busy    (epoch_busy)
);
