// Mangalia-DPI top level
//
// Frames are stored in the packet buffer while the parser classifies them.
// The scan policy decides each packet, the flow tracker ties it to its flow,
// and the dispatcher hands scanned packets to the engine slices one per flow
// at a time. Verdicts go through the tracker's completion to the release
// scheduler, which sends each packet to egress or drops it and tells the
// tracker. The table manager loads images over the host master into the idle
// epoch of every slice, and the alert DMA writes alerts to the host ring.
module mgd_top
  import mgd_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] time_ns,
    output logic        irq,

    // Ingress AXI4-Stream
    input  logic [    DATA_W-1:0] ingress_tdata,
    input  logic [BEAT_BYTES-1:0] ingress_tkeep,
    input  logic                  ingress_tlast,
    input  logic [           2:0] ingress_tuser,
    input  logic                  ingress_tvalid,
    output logic                  ingress_tready,

    // Egress AXI4-Stream
    output logic [    DATA_W-1:0] egress_tdata,
    output logic [BEAT_BYTES-1:0] egress_tkeep,
    output logic                  egress_tlast,
    output logic [           3:0] egress_tuser,
    output logic                  egress_tvalid,
    input  logic                  egress_tready,

    // DRAM AXI4 master
    output logic [    DRAM_ID_W-1:0] dram_awid,
    output logic [  DRAM_ADDR_W-1:0] dram_awaddr,
    output logic [              7:0] dram_awlen,
    output logic [              2:0] dram_awsize,
    output logic [              1:0] dram_awburst,
    output logic                     dram_awvalid,
    input  logic                     dram_awready,
    output logic [  DRAM_DATA_W-1:0] dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] dram_wstrb,
    output logic                     dram_wlast,
    output logic                     dram_wvalid,
    input  logic                     dram_wready,
    input  logic [    DRAM_ID_W-1:0] dram_bid,
    input  logic [              1:0] dram_bresp,
    input  logic                     dram_bvalid,
    output logic                     dram_bready,
    output logic [    DRAM_ID_W-1:0] dram_arid,
    output logic [  DRAM_ADDR_W-1:0] dram_araddr,
    output logic [              7:0] dram_arlen,
    output logic [              2:0] dram_arsize,
    output logic [              1:0] dram_arburst,
    output logic                     dram_arvalid,
    input  logic                     dram_arready,
    input  logic [    DRAM_ID_W-1:0] dram_rid,
    input  logic [  DRAM_DATA_W-1:0] dram_rdata,
    input  logic [              1:0] dram_rresp,
    input  logic                     dram_rlast,
    input  logic                     dram_rvalid,
    output logic                     dram_rready,

    // Host AXI4 master
    output logic [    HOST_ID_W-1:0] host_awid,
    output logic [  HOST_ADDR_W-1:0] host_awaddr,
    output logic [              7:0] host_awlen,
    output logic [              2:0] host_awsize,
    output logic [              1:0] host_awburst,
    output logic                     host_awvalid,
    input  logic                     host_awready,
    output logic [  HOST_DATA_W-1:0] host_wdata,
    output logic [HOST_DATA_W/8-1:0] host_wstrb,
    output logic                     host_wlast,
    output logic                     host_wvalid,
    input  logic                     host_wready,
    input  logic [    HOST_ID_W-1:0] host_bid,
    input  logic [              1:0] host_bresp,
    input  logic                     host_bvalid,
    output logic                     host_bready,
    output logic [    HOST_ID_W-1:0] host_arid,
    output logic [  HOST_ADDR_W-1:0] host_araddr,
    output logic [              7:0] host_arlen,
    output logic [              2:0] host_arsize,
    output logic [              1:0] host_arburst,
    output logic                     host_arvalid,
    input  logic                     host_arready,
    input  logic [    HOST_ID_W-1:0] host_rid,
    input  logic [  HOST_DATA_W-1:0] host_rdata,
    input  logic [              1:0] host_rresp,
    input  logic                     host_rlast,
    input  logic                     host_rvalid,
    output logic                     host_rready,

    // AXI4-Lite registers
    input  logic [  CSR_ADDR_W-1:0] csr_awaddr,
    input  logic                    csr_awvalid,
    output logic                    csr_awready,
    input  logic [  CSR_DATA_W-1:0] csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] csr_wstrb,
    input  logic                    csr_wvalid,
    output logic                    csr_wready,
    output logic [             1:0] csr_bresp,
    output logic                    csr_bvalid,
    input  logic                    csr_bready,
    input  logic [  CSR_ADDR_W-1:0] csr_araddr,
    input  logic                    csr_arvalid,
    output logic                    csr_arready,
    output logic [  CSR_DATA_W-1:0] csr_rdata,
    output logic [             1:0] csr_rresp,
    output logic                    csr_rvalid,
    input  logic                    csr_rready
);

  // Reset
  logic core_rst_n;

  mgd_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(core_rst_n)
  );

  // Registers
  logic regs_scan_enable;
  logic regs_fail_closed;
  logic [CLASSES-1:0] regs_class_drop;
  logic [CELL_W:0] regs_overload_threshold;
  logic [31:0] regs_flow_seed[3];
  logic [31:0] regs_flow_timeout;
  logic [HOST_ADDR_W-1:0] regs_table_addr;
  logic [31:0] regs_table_len;
  logic regs_table_start;
  logic [HOST_ADDR_W-1:0] regs_ring_base;
  logic [16:0] regs_ring_size;
  logic [15:0] regs_ring_consumer;
  logic [15:0] regs_coalesce_count;
  logic [31:0] regs_coalesce_time;
  logic [DRAM_ADDR_W-1:0] regs_flow_table_base;
  logic [31:0] regs_flow_sweep_interval;
  logic [COUNTERS-1:0] counter_increment;
  logic [SLICE_W:0] carry_mismatch_amount;
  logic unrecorded_valid;
  logic [EVENT_COUNT_W+SLICE_W-1:0] unrecorded_amount;
  logic [1:0] drop_flow_amount;

  // Table manager
  logic table_load_busy;
  logic [3:0] table_load_result;
  logic table_load_done;
  logic table_load_error;
  logic table_active_epoch;
  logic table_image_valid;
  logic [EPOCHS-1:0] table_epoch_image_valid;
  logic [IMAGE_GEN_W-1:0] table_image_gen;
  /* verilator lint_off UNUSEDSIGNAL */  // the slices read their own copies
  logic [IMAGE_GEN_W-1:0] table_epoch_image_gen[EPOCHS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EPOCHS-1:0] slice_epoch_busy[SLICES];
  logic slice_active_epoch[SLICES];
  logic [IMAGE_GEN_W-1:0] slice_epoch_image_gen[SLICES][EPOCHS];
  table_write_t table_write;
  logic [SEED_W-1:0] table_seeds[EPOCHS][HASHED_DETECTORS][MAX_LEVELS];
  port_range_t table_port_ranges[EPOCHS][PORT_RANGES];

  // Packet buffer and parser
  logic buffer_beat_valid;
  pkt_id_t buffer_ingress_id;
  logic [CELL_W:0] buffer_cells_used;
  logic parser_ready;
  logic release_sweep_done;
  logic parser_desc_valid;
  logic parser_desc_ready;
  pkt_desc_t parser_desc;

  // Policy and dispatcher
  logic policy_desc_valid;
  logic policy_desc_ready;
  pkt_desc_t policy_desc;
  logic policy_desc_scan;
  logic queue_desc_valid;
  logic queue_desc_ready;
  pkt_desc_t queue_desc;
  logic queue_desc_scan;
  logic fate_valid;
  logic [CELL_W-1:0] fate_head;
  mgd_dispatch_pkg::fate_t fate;
  flow_desc_t flow_desc;
  logic flow_desc_valid;
  logic flow_desc_ready;
  logic dispatch_sweep_done;
  logic [SLICES-1:0] slice_finish_ok;

  // Flow tracker
  logic flow_index_ready;
  logic carry_read_valid;
  logic carry_read_ready;
  flow_handle_t carry_read_flow;
  pkt_id_t carry_read_id;
  logic carry_resp_valid;
  pkt_id_t carry_resp_id;
  carry_t carry_resp;
  logic carry_ack_valid;
  job_tag_t carry_ack_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // the dispatcher takes an acknowledge by its job tag
  pkt_id_t carry_ack_id;
  flow_handle_t carry_ack_flow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic completion_valid;
  logic completion_ready;
  flow_completion_t completion;
  logic result_valid;
  flow_result_t result;
  logic [COUNTERS-1:0] flow_count_pulse;
  logic flow_overload_q;

  // Engine slices
  logic [SLICES-1:0] slice_job_valid;
  logic [SLICES-1:0] slice_job_ready;
  logic [SLICES-1:0] slice_job_credit;
  scan_job_t dispatch_job;
  logic [SLICES-1:0] slice_done;
  logic [SLICES-1:0] slice_read_valid;
  logic [SLICES-1:0] slice_read_urgent;
  logic [CELL_W-1:0] slice_read_cell[SLICES];
  logic [SLICES-1:0] slice_read_ready;
  logic [SLICES-1:0] slice_data_valid;
  logic [DATA_W-1:0] slice_data[SLICES];
  logic [CELL_W-1:0] slice_data_next[SLICES];
  logic [SLICES-1:0] slice_verdict_valid;
  logic [SLICES-1:0] slice_verdict_ready;
  logic [SLICES-1:0] finished_verdict_valid;
  logic [SLICES-1:0] finished_verdict_ready;
  logic [SLICES-1:0] alert_verdict_valid;
  logic [SLICES-1:0] release_verdict_valid;
  logic [SLICES-1:0] release_verdict_ready;
  verdict_t slice_verdict[SLICES];
  verdict_t release_verdict[SLICES];
  logic [SLICES-1:0] slice_carry_valid;
  pkt_id_t slice_carry_id[SLICES];
  job_tag_t slice_carry_tag[SLICES];
  carry_t slice_carry[SLICES];
  logic [SLICES-1:0] paced_carry_valid;
  pkt_id_t paced_carry_id[SLICES];
  job_tag_t paced_carry_tag[SLICES];
  carry_t paced_carry[SLICES];
  logic [SLICES-1:0] slice_carry_mismatch;
  logic [SLICES-1:0] slice_scan_done;
  logic [15:0] slice_scan_overhead[SLICES];
  logic [SLICES-1:0] slice_unrecorded_valid;
  logic [EVENT_COUNT_W-1:0] slice_unrecorded[SLICES];

  // Dispatcher to release
  logic dispatch_link_valid;
  logic dispatch_link_ready;
  release_link_t dispatch_link;
  logic dispatch_direct_valid;
  logic dispatch_direct_ready;
  release_verdict_t dispatch_direct;
  logic release_direct_valid;
  logic release_direct_ready;
  release_verdict_t release_direct;
  logic count_class_valid;
  pkt_class_e count_class;
  logic count_mac_error_valid;
  logic [PORT_W-1:0] count_mac_error_port;
  logic count_overload_forward;
  logic count_overload_drop;
  logic count_no_table_forward;
  logic count_no_table_drop;
  logic count_class_drop;

  // Release, egress and cell free
  logic egress_job_valid;
  logic egress_job_ready;
  pkt_id_t egress_job_id;
  logic [PKT_LEN_W-1:0] egress_job_len;
  egress_user_t egress_job_user;
  logic release_drop_valid;
  logic release_drop_ready;
  pkt_id_t release_drop_id;
  logic [PKT_LEN_W-1:0] release_drop_len;
  drop_reason_e release_drop_reason;
  logic release_notice_valid;
  pkt_id_t release_notice_id;
  logic count_verdict_valid;
  action_e count_verdict_action;
  logic count_group_valid;
  logic [STAT_GROUP_W-1:0] count_group;
  logic count_flow_drop_valid;
  logic egress_link_valid;
  logic [CELL_W-1:0] egress_link_cell;
  logic [CELL_W-1:0] egress_link_next;
  logic egress_read_valid;
  logic [CELL_W-1:0] egress_read_cell;
  logic egress_read_ready;
  logic egress_data_valid;
  logic [DATA_W-1:0] egress_data;
  /* verilator lint_off UNUSEDSIGNAL */  // egress walks the link port instead
  logic [CELL_W-1:0] egress_data_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic egress_free_valid;
  logic egress_free_ready;
  logic [CELL_W-1:0] egress_free_head;
  logic count_sent_valid;
  logic [PORT_W-1:0] count_sent_port;
  egress_user_t egress_user;

  // Alert DMA
  logic [RING_INDEX_W-1:0] alert_ring_producer;
  logic alert_count_written;
  logic alert_count_ring_drop;
  logic alert_count_queue_drop;
  logic alert_count_write_error;
  logic alert_irq_written;
  logic alert_irq_dropped;

  // Enables
  logic admit_enable;
  logic status_ready;
  logic alert_desc_valid;

  mgd_regs u_regs (
      .clk(clk),
      .rst_n(core_rst_n),
      .csr_awaddr(csr_awaddr),
      .csr_awvalid(csr_awvalid),
      .csr_awready(csr_awready),
      .csr_wdata(csr_wdata),
      .csr_wstrb(csr_wstrb),
      .csr_wvalid(csr_wvalid),
      .csr_wready(csr_wready),
      .csr_bresp(csr_bresp),
      .csr_bvalid(csr_bvalid),
      .csr_bready(csr_bready),
      .csr_araddr(csr_araddr),
      .csr_arvalid(csr_arvalid),
      .csr_arready(csr_arready),
      .csr_rdata(csr_rdata),
      .csr_rresp(csr_rresp),
      .csr_rvalid(csr_rvalid),
      .csr_rready(csr_rready),
      .regs_scan_enable(regs_scan_enable),
      .regs_fail_closed(regs_fail_closed),
      .regs_class_drop(regs_class_drop),
      .regs_overload_threshold(regs_overload_threshold),
      .regs_flow_seed(regs_flow_seed),
      .regs_flow_timeout(regs_flow_timeout),
      .regs_table_addr(regs_table_addr),
      .regs_table_len(regs_table_len),
      .regs_table_start(regs_table_start),
      .regs_ring_base(regs_ring_base),
      .regs_ring_size(regs_ring_size),
      .regs_ring_consumer(regs_ring_consumer),
      .regs_coalesce_count(regs_coalesce_count),
      .regs_coalesce_time(regs_coalesce_time),
      .regs_flow_table_base(regs_flow_table_base),
      .regs_flow_sweep_interval(regs_flow_sweep_interval),
      .status_ready(status_ready),
      .status_active_epoch(table_active_epoch),
      .status_image_valid(table_image_valid),
      .status_load_busy(table_load_busy),
      .status_table_result(table_load_result),
      .status_image_gen(table_image_gen),
      .status_ring_producer(alert_ring_producer),
      .irq_event({alert_irq_dropped, alert_irq_written, table_load_error, table_load_done}),
      .irq(irq),
      .counter_increment(counter_increment),
      .carry_mismatch_amount(carry_mismatch_amount),
      .unrecorded_valid(unrecorded_valid),
      .unrecorded_amount(unrecorded_amount),
      .drop_flow_amount(drop_flow_amount),
      .profile_valid(slice_scan_done),
      .profile_value(slice_scan_overhead)
  );

  mgd_table_manager u_table_manager (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .table_addr           (regs_table_addr),
      .table_len            (regs_table_len),
      .table_start          (regs_table_start),
      .load_busy            (table_load_busy),
      .load_result          (table_load_result),
      .load_done_pulse      (table_load_done),
      .load_error_pulse     (table_load_error),
      .active_epoch         (table_active_epoch),
      .image_valid          (table_image_valid),
      .epoch_image_valid    (table_epoch_image_valid),
      .image_gen            (table_image_gen),
      .epoch_image_gen      (table_epoch_image_gen),
      .slice_epoch_busy     (slice_epoch_busy),
      .slice_active_epoch   (slice_active_epoch),
      .slice_epoch_image_gen(slice_epoch_image_gen),
      .table_write          (table_write),
      .seeds                (table_seeds),
      .port_ranges          (table_port_ranges),
      .host_arid            (host_arid),
      .host_araddr          (host_araddr),
      .host_arlen           (host_arlen),
      .host_arsize          (host_arsize),
      .host_arburst         (host_arburst),
      .host_arvalid         (host_arvalid),
      .host_arready         (host_arready),
      .host_rid             (host_rid),
      .host_rdata           (host_rdata),
      .host_rresp           (host_rresp),
      .host_rlast           (host_rlast),
      .host_rvalid          (host_rvalid),
      .host_rready          (host_rready)
  );

  // Ingress opens once the release and dispatcher table sweeps and the flow
  // index clear after reset are done
  mgd_packet_buffer u_packet_buffer (
      .clk(clk),
      .rst_n(core_rst_n),
      .ingress_tvalid(ingress_tvalid),
      .ingress_tready(ingress_tready),
      .ingress_tdata(ingress_tdata),
      .ingress_tkeep(ingress_tkeep),
      .ingress_tlast(ingress_tlast),
      .ingress_tuser(ingress_user_t'(ingress_tuser)),
      .admit_enable(admit_enable),
      .ingress_beat_valid(buffer_beat_valid),
      .ingress_id(buffer_ingress_id),
      .cells_used(buffer_cells_used),
      .read_valid(slice_read_valid),
      .read_urgent(slice_read_urgent),
      .read_cell(slice_read_cell),
      .read_ready(slice_read_ready),
      .read_data_valid(slice_data_valid),
      .read_data(slice_data),
      .read_data_next(slice_data_next),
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
      .drop_free_valid(release_drop_valid),
      .drop_free_ready(release_drop_ready),
      .drop_free_head(release_drop_id.head)
  );

  mgd_parser u_parser (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ingress_beat_valid(buffer_beat_valid),
      .ingress_data      (ingress_tdata),
      .ingress_keep      (ingress_tkeep),
      .ingress_last      (ingress_tlast),
      .ingress_user      (ingress_user_t'(ingress_tuser)),
      .ingress_id        (buffer_ingress_id),
      .time_ns           (time_ns),
      .desc_valid        (parser_desc_valid),
      .desc_ready        (parser_desc_ready),
      .desc              (parser_desc),
      .parser_ready      (parser_ready)
  );

  mgd_dispatch_policy u_dispatch_policy (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .desc_valid           (parser_desc_valid),
      .desc_ready           (parser_desc_ready),
      .desc                 (parser_desc),
      .scan_enable          (regs_scan_enable),
      .fail_closed          (regs_fail_closed),
      .class_drop           (regs_class_drop),
      .overload_threshold   (regs_overload_threshold),
      .buffer_cells_used    (buffer_cells_used),
      .image_valid          (table_image_valid),
      .tracker_desc_valid   (policy_desc_valid),
      .tracker_desc_ready   (policy_desc_ready),
      .tracker_desc         (policy_desc),
      .tracker_desc_scan    (policy_desc_scan),
      .fate_valid           (fate_valid),
      .fate_head            (fate_head),
      .fate                 (fate),
      .count_class_valid    (count_class_valid),
      .count_class          (count_class),
      .count_mac_error_valid(count_mac_error_valid),
      .count_mac_error_port (count_mac_error_port),
      .count_overload_drop  (count_overload_drop),
      .count_no_table_drop  (count_no_table_drop),
      .count_class_drop     (count_class_drop)
  );

  // Descriptors wait for the tracker here rather than at ingress, so a
  // tracker that waits on DRAM fills the packet buffer
  mgd_flow_queue u_flow_queue (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .desc_valid        (policy_desc_valid),
      .desc_ready        (policy_desc_ready),
      .desc              (policy_desc),
      .desc_scan         (policy_desc_scan),
      .tracker_desc_valid(queue_desc_valid),
      .tracker_desc_ready(queue_desc_ready),
      .tracker_desc      (queue_desc),
      .tracker_desc_scan (queue_desc_scan)
  );

  mgd_flow_tracker u_flow_tracker (
      .clk(clk),
      .rst_n(core_rst_n),
      .flow_seed(regs_flow_seed),
      .flow_timeout(regs_flow_timeout),
      .flow_table_base(regs_flow_table_base),
      .flow_sweep_interval(regs_flow_sweep_interval),
      .time_ns(time_ns),
      .index_ready(flow_index_ready),
      .overload_active(flow_overload_q),
      .fail_closed(regs_fail_closed),
      .desc_valid(queue_desc_valid),
      .desc_ready(queue_desc_ready),
      .desc(queue_desc),
      .desc_scan(queue_desc_scan),
      .flow_desc_valid(flow_desc_valid),
      .flow_desc_ready(flow_desc_ready),
      .flow_desc(flow_desc),
      .carry_read_valid(carry_read_valid),
      .carry_read_ready(carry_read_ready),
      .carry_read_flow(carry_read_flow),
      .carry_read_id(carry_read_id),
      .carry_resp_valid(carry_resp_valid),
      .carry_resp_id(carry_resp_id),
      .carry_resp(carry_resp),
      .carry_write_valid(paced_carry_valid),
      .carry_write_id(paced_carry_id),
      .carry_write_tag(paced_carry_tag),
      .carry_write(paced_carry),
      .carry_ack_valid(carry_ack_valid),
      .carry_ack_id(carry_ack_id),
      .carry_ack_tag(carry_ack_tag),
      .carry_ack_flow(carry_ack_flow),
      .completion_valid(completion_valid),
      .completion_ready(completion_ready),
      .completion(completion),
      .result_valid(result_valid),
      .result(result),
      .notice_valid(release_notice_valid),
      .notice_id(release_notice_id),
      .dram_awid(dram_awid),
      .dram_awaddr(dram_awaddr),
      .dram_awlen(dram_awlen),
      .dram_awsize(dram_awsize),
      .dram_awburst(dram_awburst),
      .dram_awvalid(dram_awvalid),
      .dram_awready(dram_awready),
      .dram_wdata(dram_wdata),
      .dram_wstrb(dram_wstrb),
      .dram_wlast(dram_wlast),
      .dram_wvalid(dram_wvalid),
      .dram_wready(dram_wready),
      .dram_bid(dram_bid),
      .dram_bresp(dram_bresp),
      .dram_bvalid(dram_bvalid),
      .dram_bready(dram_bready),
      .dram_arid(dram_arid),
      .dram_araddr(dram_araddr),
      .dram_arlen(dram_arlen),
      .dram_arsize(dram_arsize),
      .dram_arburst(dram_arburst),
      .dram_arvalid(dram_arvalid),
      .dram_arready(dram_arready),
      .dram_rid(dram_rid),
      .dram_rdata(dram_rdata),
      .dram_rresp(dram_rresp),
      .dram_rlast(dram_rlast),
      .dram_rvalid(dram_rvalid),
      .dram_rready(dram_rready),
      .count_pulse(flow_count_pulse)
  );

  mgd_dispatcher u_dispatcher (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .sweep_done      (dispatch_sweep_done),
      .flow_desc_valid (flow_desc_valid),
      .flow_desc_ready (flow_desc_ready),
      .flow_desc       (flow_desc),
      .fate_valid      (fate_valid),
      .fate_head       (fate_head),
      .fate            (fate),
      .job_valid       (slice_job_valid),
      .job_ready       (slice_job_ready),
      .job_credit      (slice_job_credit),
      .job             (dispatch_job),
      .slice_finish_ok (slice_finish_ok),
      .slice_done      (slice_done),
      .carry_read_valid(carry_read_valid),
      .carry_read_ready(carry_read_ready),
      .carry_read_flow (carry_read_flow),
      .carry_read_id   (carry_read_id),
      .carry_resp_valid(carry_resp_valid),
      .carry_resp_id   (carry_resp_id),
      .carry_resp      (carry_resp),
      .carry_ack_valid (carry_ack_valid),
      .carry_ack_tag   (carry_ack_tag),
      .link_valid      (dispatch_link_valid),
      .link_ready      (dispatch_link_ready),
      .link            (dispatch_link),
      .direct_valid    (dispatch_direct_valid),
      .direct_ready    (dispatch_direct_ready),
      .direct          (dispatch_direct)
  );

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    mgd_engine_slice u_engine_slice (
        .clk                     (clk),
        .rst_n                   (core_rst_n),
        .job_valid               (slice_job_valid[slice]),
        .job_ready               (slice_job_ready[slice]),
        .job_credit              (slice_job_credit[slice]),
        .job                     (dispatch_job),
        .active_epoch            (slice_active_epoch[slice]),
        .epoch_image_gen         (slice_epoch_image_gen[slice]),
        .epoch_busy              (slice_epoch_busy[slice]),
        .table_write             (table_write),
        .seeds                   (table_seeds),
        .port_ranges             (table_port_ranges),
        .buffer_read_valid       (slice_read_valid[slice]),
        .buffer_read_cell        (slice_read_cell[slice]),
        .buffer_read_urgent      (slice_read_urgent[slice]),
        .buffer_read_ready       (slice_read_ready[slice]),
        .buffer_data_valid       (slice_data_valid[slice]),
        .buffer_data             (slice_data[slice]),
        .buffer_data_next        (slice_data_next[slice]),
        .verdict_valid           (slice_verdict_valid[slice]),
        .verdict_ready           (slice_verdict_ready[slice]),
        .verdict                 (slice_verdict[slice]),
        .carry_valid             (slice_carry_valid[slice]),
        .carry_id                (slice_carry_id[slice]),
        .carry_tag               (slice_carry_tag[slice]),
        .carry                   (slice_carry[slice]),
        .carry_mismatch_pulse    (slice_carry_mismatch[slice]),
        .scan_done_pulse         (slice_scan_done[slice]),
        .scan_overhead           (slice_scan_overhead[slice]),
        .verdict_unrecorded_valid(slice_unrecorded_valid[slice]),
        .verdict_unrecorded      (slice_unrecorded[slice])
    );

    mgd_carry_pacer u_carry_pacer (
        .clk      (clk),
        .rst_n    (core_rst_n),
        .in_valid (slice_carry_valid[slice]),
        .in_id    (slice_carry_id[slice]),
        .in_tag   (slice_carry_tag[slice]),
        .in_carry (slice_carry[slice]),
        .out_valid(paced_carry_valid[slice]),
        .out_id   (paced_carry_id[slice]),
        .out_tag  (paced_carry_tag[slice]),
        .out_carry(paced_carry[slice])
    );
  end

  mgd_completion u_completion (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .slice_verdict_valid (finished_verdict_valid),
      .slice_verdict_ready (finished_verdict_ready),
      .slice_verdict       (slice_verdict),
      .direct_valid        (dispatch_direct_valid),
      .direct_ready        (dispatch_direct_ready),
      .direct              (dispatch_direct),
      .completion_valid    (completion_valid),
      .completion_ready    (completion_ready),
      .completion          (completion),
      .result_valid        (result_valid),
      .result              (result),
      .release_slice_valid (release_verdict_valid),
      .release_slice_ready (release_verdict_ready),
      .release_slice       (release_verdict),
      .release_direct_valid(release_direct_valid),
      .release_direct_ready(release_direct_ready),
      .release_direct      (release_direct),
      .count_verdict_valid (count_verdict_valid),
      .count_verdict_action(count_verdict_action),
      .count_group_valid   (count_group_valid),
      .count_group         (count_group)
  );

  mgd_release u_release (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .sweep_done            (release_sweep_done),
      .link_valid            (dispatch_link_valid),
      .link_ready            (dispatch_link_ready),
      .link                  (dispatch_link),
      .direct_valid          (release_direct_valid),
      .direct_ready          (release_direct_ready),
      .direct                (release_direct),
      .slice_verdict_valid   (release_verdict_valid),
      .slice_verdict_ready   (release_verdict_ready),
      .slice_verdict         (release_verdict),
      .egress_job_valid      (egress_job_valid),
      .egress_job_ready      (egress_job_ready),
      .egress_job_id         (egress_job_id),
      .egress_job_len        (egress_job_len),
      .egress_job_user       (egress_job_user),
      .drop_valid            (release_drop_valid),
      .drop_ready            (release_drop_ready),
      .drop_id               (release_drop_id),
      .drop_len              (release_drop_len),
      .drop_reason           (release_drop_reason),
      .release_notice_valid  (release_notice_valid),
      .release_notice_id     (release_notice_id),
      .count_flow_drop_valid (count_flow_drop_valid),
      .count_overload_forward(count_overload_forward),
      .count_no_table_forward(count_no_table_forward)
  );

  mgd_egress u_egress (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .egress_job_valid (egress_job_valid),
      .egress_job_ready (egress_job_ready),
      .egress_job_id    (egress_job_id),
      .egress_job_len   (egress_job_len),
      .egress_job_user  (egress_job_user),
      .egress_link_valid(egress_link_valid),
      .egress_link_cell (egress_link_cell),
      .egress_link_next (egress_link_next),
      .egress_read_valid(egress_read_valid),
      .egress_read_cell (egress_read_cell),
      .egress_read_ready(egress_read_ready),
      .egress_data_valid(egress_data_valid),
      .egress_data      (egress_data),
      .egress_free_valid(egress_free_valid),
      .egress_free_ready(egress_free_ready),
      .egress_free_head (egress_free_head),
      .egress_tvalid    (egress_tvalid),
      .egress_tready    (egress_tready),
      .egress_tdata     (egress_tdata),
      .egress_tkeep     (egress_tkeep),
      .egress_tlast     (egress_tlast),
      .egress_tuser     (egress_user),
      .count_sent_valid (count_sent_valid),
      .count_sent_port  (count_sent_port)
  );

  assign egress_tuser = egress_user;

  // Glue between the units, and the counter events
  ingress_user_t ingress_user;
  assign ingress_user = ingress_user_t'(ingress_tuser);

  mgd_top_glue u_glue (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .parser_ready           (parser_ready),
      .release_sweep_done     (release_sweep_done),
      .dispatch_sweep_done    (dispatch_sweep_done),
      .flow_index_ready       (flow_index_ready),
      .admit_enable           (admit_enable),
      .status_ready           (status_ready),
      .buffer_cells_used      (buffer_cells_used),
      .overload_threshold     (regs_overload_threshold),
      .overload_active        (flow_overload_q),
      .slice_verdict_valid    (slice_verdict_valid),
      .slice_verdict_ready    (slice_verdict_ready),
      .slice_finish_ok        (slice_finish_ok),
      .slice_done             (slice_done),
      .finished_verdict_valid (finished_verdict_valid),
      .finished_verdict_ready (finished_verdict_ready),
      .alert_verdict_valid    (alert_verdict_valid),
      .parser_desc_valid      (parser_desc_valid),
      .parser_desc_ready      (parser_desc_ready),
      .alert_desc_valid       (alert_desc_valid),
      .ingress_beat_valid     (buffer_beat_valid),
      .ingress_last           (ingress_tlast),
      .ingress_user           (ingress_user),
      .count_sent_valid       (count_sent_valid),
      .count_sent_port        (count_sent_port),
      .count_mac_error_valid  (count_mac_error_valid),
      .count_mac_error_port   (count_mac_error_port),
      .count_class_valid      (count_class_valid),
      .count_class            (count_class),
      .count_verdict_valid    (count_verdict_valid),
      .count_verdict_action   (count_verdict_action),
      .count_group_valid      (count_group_valid),
      .count_group            (count_group),
      .count_overload_forward (count_overload_forward),
      .count_overload_drop    (count_overload_drop),
      .count_no_table_forward (count_no_table_forward),
      .count_no_table_drop    (count_no_table_drop),
      .count_class_drop       (count_class_drop),
      .count_flow_drop_valid  (count_flow_drop_valid),
      .alert_count_written    (alert_count_written),
      .alert_count_ring_drop  (alert_count_ring_drop),
      .alert_count_queue_drop (alert_count_queue_drop),
      .alert_count_write_error(alert_count_write_error),
      .flow_count_pulse       (flow_count_pulse),
      .slice_carry_mismatch   (slice_carry_mismatch),
      .slice_unrecorded_valid (slice_unrecorded_valid),
      .slice_unrecorded       (slice_unrecorded),
      .counter_increment      (counter_increment),
      .carry_mismatch_amount  (carry_mismatch_amount),
      .unrecorded_valid       (unrecorded_valid),
      .unrecorded_amount      (unrecorded_amount),
      .drop_flow_amount       (drop_flow_amount)
  );

  mgd_alert_dma u_alert_dma (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .time_ns          (time_ns),
      .desc_valid       (alert_desc_valid),
      .desc             (parser_desc),
      .verdict_valid    (alert_verdict_valid),
      .verdict          (slice_verdict),
      .ring_base        (regs_ring_base),
      .ring_size        (regs_ring_size),
      .ring_consumer    (regs_ring_consumer),
      .ring_producer    (alert_ring_producer),
      .coalesce_count   (regs_coalesce_count),
      .coalesce_time    (regs_coalesce_time),
      .host_awid        (host_awid),
      .host_awaddr      (host_awaddr),
      .host_awlen       (host_awlen),
      .host_awsize      (host_awsize),
      .host_awburst     (host_awburst),
      .host_awvalid     (host_awvalid),
      .host_awready     (host_awready),
      .host_wdata       (host_wdata),
      .host_wstrb       (host_wstrb),
      .host_wlast       (host_wlast),
      .host_wvalid      (host_wvalid),
      .host_wready      (host_wready),
      .host_bid         (host_bid),
      .host_bresp       (host_bresp),
      .host_bvalid      (host_bvalid),
      .host_bready      (host_bready),
      .count_written    (alert_count_written),
      .count_ring_drop  (alert_count_ring_drop),
      .count_queue_drop (alert_count_queue_drop),
      .count_write_error(alert_count_write_error),
      .irq_written      (alert_irq_written),
      .irq_dropped      (alert_irq_dropped)
  );

  // Outputs left unused on purpose, gathered for lint
  /* verilator lint_off UNUSEDSIGNAL */  // drop details are counted elsewhere
  logic unused_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_idle = ^{
      table_epoch_image_valid, release_drop_id.gen, release_drop_len, release_drop_reason
  };

endmodule
