// Egress testbench: packet buffer, release scheduler and egress together
//
// Frames of known contents enter the buffer, a dispatcher model links each
// one and gives it a verdict after a random delay, and the egress stream is
// drained by a sink with random backpressure. Every passed frame must leave
// whole, in release order, with its bytes, keep, last and user; every dropped
// one must not leave; and every cell must come back to the free lists. One
// mode resets the block in mid-traffic and offers a frame in the first cycle
// after the reset ends.
module tb_egress;
  import mgd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int NONE = -1;

  `include "mgd_tb_harness.svh"

  // Ingress
  logic ingress_tvalid;
  logic ingress_tready;
  logic [DATA_W-1:0] ingress_tdata;
  logic [BEAT_BYTES-1:0] ingress_tkeep;
  logic ingress_tlast;
  ingress_user_t ingress_tuser;
  logic ingress_beat_valid;
  pkt_id_t ingress_id;
  logic [CELL_W:0] cells_used;

  // Engine ports, idle here
  logic [SLICES-1:0] read_valid;
  logic [SLICES-1:0] read_urgent;
  logic [CELL_W-1:0] read_cell[SLICES];
  logic [SLICES-1:0] read_ready;
  logic [SLICES-1:0] read_data_valid;
  logic [DATA_W-1:0] read_data[SLICES];
  logic [CELL_W-1:0] read_data_next[SLICES];

  // Buffer to egress
  logic egress_read_valid;
  logic [CELL_W-1:0] egress_read_cell;
  logic egress_read_ready;
  logic egress_data_valid;
  logic [DATA_W-1:0] egress_data;
  logic [CELL_W-1:0] egress_data_next;
  logic egress_link_valid;
  logic [CELL_W-1:0] egress_link_cell;
  logic [CELL_W-1:0] egress_link_next;
  logic egress_free_valid;
  logic egress_free_ready;
  logic [CELL_W-1:0] egress_free_head;

  // Release
  logic sweep_done;
  logic link_valid;
  logic link_ready;
  release_link_t link;
  logic direct_valid;
  logic direct_ready;
  release_verdict_t direct;
  logic [SLICES-1:0] slice_verdict_valid;
  logic [SLICES-1:0] slice_verdict_ready;
  verdict_t slice_verdict[SLICES];
  logic egress_job_valid;
  logic egress_job_ready;
  pkt_id_t egress_job_id;
  logic [PKT_LEN_W-1:0] egress_job_len;
  egress_user_t egress_job_user;
  logic drop_valid;
  logic drop_ready;
  pkt_id_t drop_id;
  logic [PKT_LEN_W-1:0] drop_len;
  drop_reason_e drop_reason;
  logic release_notice_valid;
  pkt_id_t release_notice_id;
  logic count_flow_drop_valid;
  logic count_overload_forward;
  logic count_no_table_forward;

  // Egress stream
  logic egress_tvalid;
  logic egress_tready;
  logic [DATA_W-1:0] egress_tdata;
  logic [BEAT_BYTES-1:0] egress_tkeep;
  logic egress_tlast;
  egress_user_t egress_tuser;
  logic count_sent_valid;
  logic [PORT_W-1:0] count_sent_port;

  mgd_packet_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_tvalid(ingress_tvalid),
      .ingress_tready(ingress_tready),
      .ingress_tdata(ingress_tdata),
      .ingress_tkeep(ingress_tkeep),
      .ingress_tlast(ingress_tlast),
      .ingress_tuser(ingress_tuser),
      .admit_enable(sweep_done),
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
      .drop_free_valid(drop_valid),
      .drop_free_ready(drop_ready),
      .drop_free_head(drop_id.head)
  );

  mgd_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .link_valid(link_valid),
      .link_ready(link_ready),
      .link(link),
      .direct_valid(direct_valid),
      .direct_ready(direct_ready),
      .direct(direct),
      .slice_verdict_valid(slice_verdict_valid),
      .slice_verdict_ready(slice_verdict_ready),
      .slice_verdict(slice_verdict),
      .egress_job_valid(egress_job_valid),
      .egress_job_ready(egress_job_ready),
      .egress_job_id(egress_job_id),
      .egress_job_len(egress_job_len),
      .egress_job_user(egress_job_user),
      .drop_valid(drop_valid),
      .drop_ready(drop_ready),
      .drop_id(drop_id),
      .drop_len(drop_len),
      .drop_reason(drop_reason),
      .release_notice_valid(release_notice_valid),
      .release_notice_id(release_notice_id),
      .count_flow_drop_valid(count_flow_drop_valid),
      .count_overload_forward(count_overload_forward),
      .count_no_table_forward(count_no_table_forward)
  );

  mgd_egress u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .egress_job_valid(egress_job_valid),
      .egress_job_ready(egress_job_ready),
      .egress_job_id(egress_job_id),
      .egress_job_len(egress_job_len),
      .egress_job_user(egress_job_user),
      .egress_link_valid(egress_link_valid),
      .egress_link_cell(egress_link_cell),
      .egress_link_next(egress_link_next),
      .egress_read_valid(egress_read_valid),
      .egress_read_cell(egress_read_cell),
      .egress_read_ready(egress_read_ready),
      .egress_data_valid(egress_data_valid),
      .egress_data(egress_data),
      .egress_free_valid(egress_free_valid),
      .egress_free_ready(egress_free_ready),
      .egress_free_head(egress_free_head),
      .egress_tvalid(egress_tvalid),
      .egress_tready(egress_tready),
      .egress_tdata(egress_tdata),
      .egress_tkeep(egress_tkeep),
      .egress_tlast(egress_tlast),
      .egress_tuser(egress_tuser),
      .count_sent_valid(count_sent_valid),
      .count_sent_port(count_sent_port)
  );

  // Settings
  int unsigned packets;
  int unsigned len_min;
  int unsigned len_max;
  int unsigned gap_pct;
  int unsigned tready_pct;
  int unsigned drop_pct;
  int unsigned delay_max;
  int unsigned reset_after;

  // Packet records, indexed by arrival number
  pkt_id_t packet_id[];
  int unsigned packet_len[];
  logic [PORT_W-1:0] packet_port[];
  bit packet_drop[];
  egress_status_e packet_status[];
  bit packet_lost[];
  int head_owner[CELLS];

  int unsigned done_count;
  int unsigned sent_count;
  int unsigned dropped_count;
  int unsigned lost_count;
  int unsigned sent_port_expected[PORTS];
  int unsigned sent_port_seen[PORTS];
  int unsigned stall_cycles;
  int unsigned beat_cycles;
  int unsigned ready_work_cycles;

  // Ingress driver
  int unsigned in_number;
  int unsigned in_beat;
  int unsigned link_queue[$];

  task automatic drive_beat();
    int unsigned beats;
    beats = frame_beats(packet_len[in_number]);
    ingress_tvalid <= 1'b1;
    ingress_tdata  <= beat_data(in_number, in_beat);
    ingress_tlast  <= (in_beat == beats - 1);
    ingress_tuser  <= '{mac_error: 1'b0, port: packet_port[in_number]};
    ingress_tkeep  <= beat_keep(packet_len[in_number], in_beat);
  endtask

  // In reset a frame cut short is lost, and the next frame is offered at
  // once, so it waits on tready from the first cycle after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_beat != 0) in_number++;
      in_beat = 0;
      if (in_number < packets) drive_beat();
    end else begin
      if (ingress_tvalid && ingress_tready) begin
        if (in_beat == 0) packet_id[in_number] = ingress_id;
        if (ingress_tlast) begin
          head_owner[packet_id[in_number].head] = in_number;
          link_queue.push_back(in_number);
          in_number++;
          in_beat = 0;
        end else begin
          in_beat++;
        end
      end
      if (in_number < packets && (!ingress_tvalid || ingress_tready)) begin
        if (in_beat != 0 || $urandom_range(99) >= gap_pct) begin
          drive_beat();
        end else begin
          ingress_tvalid <= 1'b0;
        end
      end else if (in_number >= packets) begin
        ingress_tvalid <= 1'b0;
      end
    end
  end

  // Dispatcher model: link first, then a verdict after a random delay
  bit link_busy;
  int unsigned link_number;
  int unsigned verdict_queue[$];
  int unsigned verdict_due[$];
  bit direct_busy;
  int unsigned direct_number;
  bit slice_busy;
  int unsigned slice_number;
  int unsigned slice_index;

  task automatic draw_outcome(int unsigned n);
    packet_drop[n] = ($urandom_range(99) < drop_pct);
    case ($urandom_range(
        2
    ))
      0: packet_status[n] = STATUS_SCANNED;
      1: packet_status[n] = STATUS_ALERTED;
      default: packet_status[n] = STATUS_UNSCANNED;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      link_busy   = 1'b0;
      direct_busy = 1'b0;
      slice_busy  = 1'b0;
      link_valid <= 1'b0;
      direct_valid <= 1'b0;
      slice_verdict_valid <= '0;
    end else begin
      if (link_busy && link_ready) begin
        link_busy = 1'b0;
        draw_outcome(link_number);
        verdict_queue.push_back(link_number);
        verdict_due.push_back(cycle + $urandom_range(delay_max));
      end
      if (!link_busy && link_queue.size() != 0) begin
        link_number = link_queue.pop_front();
        link_busy   = 1'b1;
      end
      link_valid <= link_busy;
      link.id <= packet_id[link_number];
      link.pred <= '0;
      link.pred_valid <= 1'b0;
      link.pkt_len <= PKT_LEN_W'(packet_len[link_number]);
      link.port <= packet_port[link_number];

      // Verdicts: unscanned ones direct, the others from a random slice
      if (direct_busy && direct_ready) direct_busy = 1'b0;
      if (slice_busy && slice_verdict_ready[slice_index]) slice_busy = 1'b0;
      if (verdict_queue.size() != 0 && verdict_due[0] <= cycle) begin
        int unsigned n;
        n = verdict_queue[0];
        if (packet_status[n] == STATUS_UNSCANNED || (packet_drop[n] && n % 2 == 0)) begin
          if (!direct_busy) begin
            direct_number = verdict_queue.pop_front();
            void'(verdict_due.pop_front());
            direct_busy = 1'b1;
          end
        end else if (!slice_busy) begin
          slice_number = verdict_queue.pop_front();
          void'(verdict_due.pop_front());
          slice_index = $urandom_range(SLICES - 1);
          slice_busy  = 1'b1;
        end
      end
      direct_valid <= direct_busy;
      direct.id <= packet_id[direct_number];
      direct.drop <= packet_drop[direct_number];
      direct.reason <= packet_drop[direct_number] ? DROP_CLASS : DROP_NONE;
      direct.status <= STATUS_UNSCANNED;
      direct.action <= ACTION_PASS;
      slice_verdict_valid <= '0;
      slice_verdict_valid[slice_index] <= slice_busy;
      begin
        verdict_t v;
        v = '0;
        v.id = packet_id[slice_number];
        v.action = packet_drop[slice_number] ? ACTION_DROP
            : (packet_status[slice_number] == STATUS_ALERTED) ? ACTION_ALERT : ACTION_PASS;
        slice_verdict[slice_index] <= v;
      end
    end
  end

  // Release order of passed packets, as egress must send them
  int unsigned send_queue[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (egress_job_valid && egress_job_ready) begin
        int n;
        n = head_owner[egress_job_id.head];
        if (n == NONE || packet_id[n] !== egress_job_id) $fatal(1, "egress job for unknown id");
        if (packet_drop[n]) $fatal(1, "packet %0d sent to egress, its verdict drops it", n);
        send_queue.push_back(n);
      end
      if (drop_valid && drop_ready) begin
        int n;
        n = head_owner[drop_id.head];
        if (n == NONE || packet_id[n] !== drop_id) $fatal(1, "drop for unknown id");
        if (!packet_drop[n]) $fatal(1, "packet %0d dropped, its verdict passes it", n);
        dropped_count++;
        done_count++;
      end
    end
  end

  // Stream sink
  int unsigned out_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_beat = 0;
      egress_tready <= 1'b0;
    end else begin
      if (egress_tvalid && !egress_tready) stall_cycles++;
      if (send_queue.size() != 0 && egress_tready) ready_work_cycles++;
      if (egress_tvalid && egress_tready) begin
        int unsigned n;
        int unsigned beats;
        logic [DATA_W-1:0] expected;
        logic [BEAT_BYTES-1:0] keep;
        beat_cycles++;
        if (send_queue.size() == 0) $fatal(1, "egress beat with no released packet");
        n = send_queue[0];
        beats = frame_beats(packet_len[n]);
        expected = beat_data(n, out_beat);
        keep = beat_keep(packet_len[n], out_beat);
        if (egress_tkeep !== keep)
          $fatal(1, "packet %0d beat %0d: tkeep %h", n, out_beat, egress_tkeep);
        for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
          if (keep[b] && egress_tdata[8*b+:8] !== expected[8*b+:8]) begin
            $fatal(1, "packet %0d beat %0d byte %0d: %02x, expected %02x", n, out_beat, b,
                   egress_tdata[8*b+:8], expected[8*b+:8]);
          end
        end
        if (egress_tlast !== (out_beat == beats - 1)) begin
          $fatal(1, "packet %0d beat %0d: tlast %0d", n, out_beat, egress_tlast);
        end
        if (egress_tuser.port !== packet_port[n] || egress_tuser.status !== packet_status[n]) begin
          $fatal(1, "packet %0d: tuser %p", n, egress_tuser);
        end
        if (egress_tlast) begin
          void'(send_queue.pop_front());
          out_beat = 0;
          sent_count++;
          done_count++;
          sent_port_expected[packet_port[n]]++;
        end else begin
          out_beat++;
        end
      end
      if (count_sent_valid) sent_port_seen[count_sent_port]++;
      egress_tready <= ($urandom_range(99) < tready_pct);
    end
  end

  // Reset in mid-traffic: every packet not yet out is lost
  task automatic reset_block();
    $display("tb_egress: reset at cycle %0d with %0d packets out", cycle, done_count);
    harness_assert_reset();
    repeat (4) @(posedge clk);
    lost_count = in_number - done_count;
    link_queue.delete();
    verdict_queue.delete();
    verdict_due.delete();
    send_queue.delete();
    foreach (head_owner[h]) head_owner[h] = NONE;
    done_count = in_number;
    foreach (sent_port_expected[p]) sent_port_expected[p] = sent_port_seen[p];
    harness_release_reset(0);
    @(posedge clk);
    if (cells_used != 0) $fatal(1, "cells_used %0d after reset", cells_used);
  endtask

  // Main sequence
  initial begin
    string mode;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    packets = 800;
    len_min = MIN_PKT_BYTES;
    len_max = 2000;
    gap_pct = 20;
    tready_pct = 70;
    drop_pct = 25;
    delay_max = 200;
    reset_after = 0;
    case (mode)
      "random": ;
      "jumbo": begin
        packets = 150;
        len_min = 8000;
        len_max = MAX_PKT_BYTES;
        gap_pct = 0;
        tready_pct = 100;
        drop_pct = 10;
        delay_max = 10;
      end
      "stall": begin
        tready_pct = 20;
        gap_pct = 0;
      end
      "reset": begin
        reset_after = 300;
      end
      default:  $fatal(1, "unknown mode %s", mode);
    endcase
    void'($value$plusargs("packets=%d", packets));
    $display("tb_egress: mode %s, %0d packets", mode, packets);

    packet_id = new[packets + 2];
    packet_len = new[packets + 2];
    packet_port = new[packets + 2];
    packet_drop = new[packets + 2];
    packet_status = new[packets + 2];
    packet_lost = new[packets + 2];
    foreach (packet_len[n]) begin
      packet_len[n]  = $urandom_range(len_max, len_min);
      packet_port[n] = PORT_W'($urandom);
    end
    foreach (head_owner[h]) head_owner[h] = NONE;

    read_valid  = '0;
    read_urgent = '0;
    foreach (read_cell[r]) read_cell[r] = '0;
    link   = '0;
    direct = '0;
    foreach (slice_verdict[s]) slice_verdict[s] = '0;

    harness_release_reset(5);

    if (reset_after != 0) begin
      while (done_count < reset_after) @(posedge clk);
      repeat ($urandom_range(40)) @(posedge clk);
      reset_block();
    end

    while (done_count < packets) @(posedge clk);
    repeat (300) @(posedge clk);

    if (send_queue.size() != 0) $fatal(1, "%0d released packets never sent", send_queue.size());
    if (cells_used != 1) $fatal(1, "cells_used %0d at the end, expected 1", cells_used);
    foreach (sent_port_expected[p]) begin
      if (sent_port_seen[p] != sent_port_expected[p]) begin
        $fatal(1, "port %0d: %0d sent pulses, expected %0d", p, sent_port_seen[p],
               sent_port_expected[p]);
      end
    end
    $display("tb_egress: %0d sent, %0d dropped, %0d lost to reset, %0d cycles", sent_count,
             dropped_count, lost_count, cycle);
    $display("tb_egress: %0d beats, %0d cycles with tvalid held by the sink", beat_cycles,
             stall_cycles);
    $display("tb_egress: %0d beats in %0d cycles with a released packet and tready", beat_cycles,
             ready_work_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
