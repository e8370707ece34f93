// C1 stage of the context cache. C1 compares the stored key with the
// packet's, applies the TCP case table, takes ownership of the entry and
// links the packet behind the flow's last one. A key mismatch, or a lookup
// held behind an older one of its rows, goes back to its return slot. A
// fill arrives with the first lookup parked on it and is checked from the
// DRAM record itself, and evictions build their write-back record.
module mgd_flow_c1
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // last-seen times keep bits 43:20 only
    input logic [63:0] time_ns,
    input logic [31:0] flow_timeout,
    // Op taken in C0
    input logic take_fill,
    input logic take_replay,
    input logic fill_error,
    input flow_record_t fill_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input flow_op_t replay_op,
    input logic [FLOW_RECORD_W-1:0] replay_record,
    input kind_e index_kind,
    input logic index_shed,
    input logic fail_closed,
    input flow_op_t in_op,
    input logic [FLOW_RECORD_W-1:0] c0_record,
    input logic c1_valid_next,
    input logic [ENTRY_W-1:0] c1_entry_next,
    input logic [FLOW_SET_W-1:0] capture_set,
    input logic writeback,
    // Entry state
    input logic [ENTRIES-1:0][FLOW_GEN_W-1:0] generation_q,
    input logic [ENTRIES-1:0] carry_ok_q,
    input logic [ENTRIES-1:0] range_valid_q,
    input logic [ENTRIES-1:0] drop_flow_q,
    input logic [ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    input logic [ENTRIES-1:0] last_valid_q,
    input logic [ENTRIES-1:0] untrusted_q,
    input logic [FLOW_GEN_W-1:0] next_generation_q,
    input logic late_valid_q,
    input logic late_fresh_q,
    input logic [ENTRY_W-1:0] late_entry_q,
    input logic [FLOW_GEN_W-1:0] late_generation_q,
    input logic c1_write_q,
    input logic [ENTRY_W-1:0] c1_write_entry_q,
    // Context arrays
    input logic [$bits(flow_key_t)+$bits(flow_tcp_t)-1:0] l_read_raw,
    input flow_range_t range_read_data,
    input carry_t carry_read_data,
    output logic l_write,
    output logic [ENTRY_W-1:0] l_write_entry,
    output flow_key_t l_write_key,
    output flow_tcp_t l_write_tcp,
    output logic writeback_data_valid,
    output flow_record_t writeback_data,
    // Release notices
    input logic notice_dec,
    input logic [ENTRY_W-1:0] notice_entry,
    input pkt_id_t notice_id,
    output logic notice_last,
    output logic [ENTRY_W-1:0] notice_last_entry_q,
    // Hold behind an older lookup of the same rows
    input logic c1_held,
    // State of C1
    output logic c1_valid_q,
    output kind_e c1_kind_q,
    output flow_op_t c1_op_q,
    output logic [ENTRY_W-1:0] c1_entry_q,
    output logic c1_update,
    output logic c1_mismatch,
    output logic c1_give_up,
    output logic c1_finish,
    output logic restart,
    // Results
    output logic out_push,
    output flow_desc_t out_desc,
    output logic rematch_push,
    output flow_op_t rematch_op,
    output logic packet_write,
    output logic [CELL_W-1:0] packet_write_index,
    output packet_entry_t packet_write_data,
    output logic [COUNTERS-1:0] count_pulse
);

  // C1 registers
  logic [FLOW_RECORD_W-1:0] c1_record_q;
  logic c1_fill_q;
  logic c1_fill_error_q;
  flow_key_t c1_fill_key_q;
  flow_tcp_t c1_fill_tcp_q;
  logic c1_writeback_q;
  logic [FLOW_WAYS-1:0][FLOW_GEN_W-1:0] c1_set_generation_q;
  logic [FLOW_WAYS-1:0][3:0] c1_set_flags_q;

  logic c1_shed_q;
  logic c1_shed_drop_q;

  // The end of the packet's sequence range is summed on the way into C1, to
  // keep the adder off the TCP case table
  /* verilator lint_off UNUSEDSIGNAL */  // sequence, length and flags only
  flow_op_t capture_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] c1_seq_end_q;
  logic [31:0] c1_seq_end_syn_q;

  assign capture_op = (take_fill || take_replay) ? replay_op : in_op;

  always_ff @(posedge clk) begin
    c1_seq_end_q <= capture_op.desc.tcp_seq + 32'(capture_op.desc.payload_len);
    c1_seq_end_syn_q <= capture_op.desc.tcp_seq + 32'(capture_op.desc.payload_len) +
        32'(capture_op.desc.tcp_flags[1]);
  end

  // Release notice stage of the last-packet check
  logic notice_last_q;
  pkt_id_t notice_last_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_last_q <= 1'b0;
    end else begin
      notice_last_q <= notice_dec;
    end
  end

  always_ff @(posedge clk) begin
    if (notice_dec) begin
      notice_last_entry_q <= notice_entry;
      notice_last_id_q <= notice_id;
    end
  end

  // Capture from C0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c1_kind_q <= KIND_PASS;
      c1_writeback_q <= 1'b0;
      c1_fill_q <= 1'b0;
      c1_fill_error_q <= 1'b0;
      c1_shed_q <= 1'b0;
      c1_shed_drop_q <= 1'b0;
      c1_set_flags_q <= '0;
    end else begin
      c1_valid_q <= c1_valid_next;
      c1_kind_q <= (take_fill || take_replay) ? KIND_HIT : index_kind;
      c1_writeback_q <= writeback;
      c1_fill_q <= take_fill;
      c1_fill_error_q <= fill_error;
      c1_shed_q <= !take_fill && !take_replay && index_shed;
      c1_shed_drop_q <= fail_closed;
      // The four ways of the set are captured before the victim is known and
      // the victim's way is picked in C1, to keep the victim choice off this
      // path
      for (int way = 0; way < FLOW_WAYS; way++) begin
        c1_set_flags_q[way] <= {
          carry_ok_q[{capture_set, 2'(way)}],
          range_valid_q[{capture_set, 2'(way)}],
          drop_flow_q[{capture_set, 2'(way)}],
          1'b0
        };
        if (late_valid_q && late_fresh_q && late_entry_q == {capture_set, 2'(way)}) begin
          c1_set_flags_q[way] <= '0;
        end
      end
      // A fill writes its flags in this cycle
      if (take_fill) begin
        c1_set_flags_q[c1_entry_next[1:0]] <= {
          fill_record.carry_ok && !fill_error,
          fill_record.range_valid && !fill_error,
          fill_record.drop_flow && !fill_error,
          1'b0
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    c1_fill_key_q <= fill_record.key;
    c1_fill_tcp_q <= fill_record.tcp;
    if (take_fill || take_replay) begin
      c1_op_q <= replay_op;
      c1_record_q <= replay_record;
    end else begin
      c1_op_q <= in_op;
      c1_record_q <= c0_record;
    end
    c1_entry_q <= c1_entry_next;
    for (int way = 0; way < FLOW_WAYS; way++) begin
      c1_set_generation_q[way] <= generation_q[{capture_set, 2'(way)}];
      if (late_valid_q && late_fresh_q && late_entry_q == {capture_set, 2'(way)}) begin
        c1_set_generation_q[way] <= late_generation_q;
      end
    end
    // A fill writes its generation in this cycle
    if (take_fill) begin
      c1_set_generation_q[c1_entry_next[1:0]] <= fill_record.generation;
    end
  end


  // C1: lookup array data with forwarding of the previous write
  logic l_last_valid_q;
  logic [ENTRY_W-1:0] l_last_entry_q;
  flow_key_t l_last_key_q;
  flow_tcp_t l_last_tcp_q;
  flow_key_t c1_key;
  flow_tcp_t c1_tcp;

  always_comb begin
    {c1_key, c1_tcp} = l_read_raw;
    if (c1_fill_q) begin
      c1_key = c1_fill_key_q;
      c1_tcp = c1_fill_tcp_q;
    end else if (l_last_valid_q && l_last_entry_q == c1_entry_q) begin
      c1_key = l_last_key_q;
      c1_tcp = l_last_tcp_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_last_valid_q <= 1'b0;
    end else begin
      l_last_valid_q <= l_write;
    end
  end

  always_ff @(posedge clk) begin
    l_last_entry_q <= l_write_entry;
    l_last_key_q   <= l_write_key;
    l_last_tcp_q   <= l_write_tcp;
  end

  // Write-back record from the evicted entry
  always_comb begin
    writeback_data = '0;
    writeback_data.key = c1_key;
    writeback_data.tcp = c1_tcp;
    writeback_data.generation = c1_set_generation_q[c1_entry_q[1:0]];
    {writeback_data.carry_ok, writeback_data.range_valid, writeback_data.drop_flow,
     writeback_data.spare} = c1_set_flags_q[c1_entry_q[1:0]];
    writeback_data.range = range_read_data;
    writeback_data.carry = carry_read_data;
  end

  assign writeback_data_valid = c1_writeback_q;

  // C1: key check, TCP case table and ownership
  logic [TIME_W-1:0] now;
  logic key_match;
  logic c1_lookup;
  logic c1_back;
  logic timed_out;
  logic untrusted;
  logic fresh;
  logic is_tcp;
  logic syn;
  logic [31:0] seq;
  logic [31:0] seq_end;
  tcp_case_e tcp_case;
  flow_tcp_t tcp_next;
  logic [FLOW_GEN_W-1:0] c1_generation;
  logic pred_valid;

  assign now = time_ns[TIME_SHIFT+:TIME_W];
  assign key_match = c1_key == c1_op_q.key;
  assign c1_lookup = c1_valid_q && (c1_kind_q == KIND_HIT || c1_kind_q == KIND_INSTALL);
  // The entry's own flops lag C1 by a cycle, so the write of the op ahead is
  // forwarded into every read of them here
  logic c1_write_same;

  assign c1_write_same = c1_write_q && c1_write_entry_q == c1_entry_q;
  // A record read with an error response is claimed by the first lookup
  // replayed on it, without a key compare, and restarts as a new flow
  assign untrusted = c1_kind_q == KIND_HIT &&
      (c1_fill_q ? c1_fill_error_q : untrusted_q[c1_entry_q] && !c1_write_same);
  assign c1_mismatch = c1_valid_q && c1_kind_q == KIND_HIT && !key_match && !untrusted && !c1_held;
  // A packet that has already rejected REJECTS candidates and meets one more
  // false match passes untracked instead of going back to the index. Equal
  // hash seeds or a chosen key set can make this happen.
  assign c1_give_up = c1_mismatch && c1_op_q.reject_count == 2'(REJECTS);
  assign c1_update = c1_lookup && !c1_mismatch && !c1_held;


  // Last packet of each entry, two copies with the same writes: one read for
  // C1 and one for release notices
  logic last_read;
  logic last_write;
  pkt_id_t last_write_id;
  logic [$bits(pkt_id_t)-1:0] last_c1_raw;
  logic [$bits(pkt_id_t)-1:0] last_notice_raw;
  logic last_forward_q;
  logic [ENTRY_W-1:0] last_forward_entry_q;
  pkt_id_t last_forward_id_q;
  pkt_id_t c1_last;

  // An op that passes untracked has no entry, so it reads nothing
  assign last_read = take_fill || take_replay || (c1_valid_next && index_kind != KIND_PASS);
  assign last_write = c1_update;
  assign last_write_id = c1_op_q.desc.id;

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(pkt_id_t))
  ) u_last_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (last_read),
      .read_addr (c1_entry_next),
      .read_data (last_c1_raw),
      .write_en  (last_write),
      .write_addr(c1_entry_q),
      .write_data(last_write_id)
  );

  mgd_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(pkt_id_t))
  ) u_last_notice_array (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (notice_dec),
      .read_addr (notice_entry),
      .read_data (last_notice_raw),
      .write_en  (last_write),
      .write_addr(c1_entry_q),
      .write_data(last_write_id)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_forward_q <= 1'b0;
    end else begin
      last_forward_q <= last_write;
    end
  end

  always_ff @(posedge clk) begin
    last_forward_entry_q <= c1_entry_q;
    last_forward_id_q <= last_write_id;
  end

  assign c1_last = (last_forward_q && last_forward_entry_q == c1_entry_q) ?
      last_forward_id_q : pkt_id_t'(last_c1_raw);

  pkt_id_t notice_last_id;

  // A release notice clears the last-packet bit a cycle late, after its array
  // read, so C1 checks both the new notice and the one in this stage
  assign notice_last_id = (last_forward_q && last_forward_entry_q == notice_last_entry_q) ?
      last_forward_id_q : pkt_id_t'(last_notice_raw);
  assign notice_last = notice_last_q &&
      (last_valid_q[notice_last_entry_q] ||
       (c1_write_q && c1_write_entry_q == notice_last_entry_q)) &&
      notice_last_id == notice_last_id_q;

  // The expiry time is registered, so C1 needs one subtract. Idle times past
  // 2^23 units (about 2.4 hours) wrap and read as recent.
  logic [TIME_W-1:0] expiry_q;
  logic timeout_on_q;
  logic [TIME_W-1:0] idle_past_expiry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiry_q <= '0;
      timeout_on_q <= 1'b0;
    end else begin
      expiry_q <= now - flow_timeout[TIME_W-1:0];
      timeout_on_q <= flow_timeout[TIME_W-1:0] != 0;
    end
  end

  assign idle_past_expiry = expiry_q - c1_tcp.last_seen;
  assign timed_out = c1_kind_q == KIND_HIT && timeout_on_q && idle_past_expiry != 0 &&
      !idle_past_expiry[TIME_W-1] && in_flight_q[c1_entry_q] == 0 && !c1_write_same;
  assign restart = timed_out || untrusted;
  assign fresh = c1_kind_q == KIND_INSTALL || restart;
  assign is_tcp = c1_op_q.desc.pkt_class == CLASS_TCP;
  assign syn = c1_op_q.desc.tcp_flags[1];
  assign seq = c1_op_q.desc.tcp_seq;
  assign seq_end = c1_seq_end_q;
  // The generation of the C1 entry comes from the ways captured in C0, so the
  // packet table write needs no read of the whole array. An install takes
  // the generation it was given in C0, and a restart in either of the two
  // cycles before on the same entry is forwarded, because the generation
  // flops take it a cycle after C1.
  logic [FLOW_GEN_W-1:0] c1_install_generation_q;
  logic [1:0] restart_last_q;
  logic [1:0][ENTRY_W-1:0] restart_last_entry_q;
  logic [1:0][FLOW_GEN_W-1:0] restart_last_generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_last_q <= '0;
    end else begin
      restart_last_q <= {restart_last_q[0], c1_update && restart};
    end
  end

  always_ff @(posedge clk) begin
    c1_install_generation_q <= next_generation_q;
    restart_last_entry_q <= {restart_last_entry_q[0], c1_entry_q};
    restart_last_generation_q <= {restart_last_generation_q[0], next_generation_q};
  end

  assign c1_generation = restart ? next_generation_q :
      c1_kind_q == KIND_INSTALL ? c1_install_generation_q :
      (restart_last_q[0] && restart_last_entry_q[0] == c1_entry_q) ?
      restart_last_generation_q[0] :
      (restart_last_q[1] && restart_last_entry_q[1] == c1_entry_q) ?
      restart_last_generation_q[1] : c1_set_generation_q[c1_entry_q[1:0]];

  always_comb begin
    tcp_next = c1_tcp;
    if (fresh) begin
      tcp_next.tcp_state = 2'd0;
    end
    tcp_next.last_seen = now;
    tcp_case = TCP_CASE_NONE;
    if (is_tcp && c1_op_q.scan) begin
      if (syn || tcp_next.tcp_state == 2'd0) begin
        tcp_case = TCP_CASE_INIT;
        tcp_next.tcp_state = 2'd1;
        tcp_next.expected = c1_seq_end_syn_q;
      end else if (seq == c1_tcp.expected) begin
        tcp_case = TCP_CASE_IN_ORDER;
        tcp_next.expected = seq_end;
      end else if (seq_after(seq, c1_tcp.expected)) begin
        tcp_case = TCP_CASE_GAP;
        tcp_next.expected = seq_end;
      end else if (seq_after(seq_end, c1_tcp.expected)) begin
        tcp_case = TCP_CASE_OVERLAP;
        tcp_next.expected = seq_end;
      end else begin
        tcp_case = TCP_CASE_RETRANSMIT;
      end
    end
  end

  assign pred_valid = !fresh && (last_valid_q[c1_entry_q] || c1_write_same) &&
      !(notice_dec && notice_entry == c1_entry_q && notice_id == c1_last) &&
      !(notice_last && notice_last_entry_q == c1_entry_q);

  // Lookup array write. A fill's own outcome is decided from registers (the
  // key from DRAM against the packet's), so the data select does not wait
  // for the key compare of a hit.
  logic fill_keeps_record;

  assign fill_keeps_record = c1_fill_q &&
      (c1_held || (c1_fill_key_q != c1_op_q.key && !c1_fill_error_q));

  always_comb begin
    l_write = c1_update || (c1_valid_q && c1_fill_q);
    l_write_entry = c1_entry_q;
    l_write_key = c1_op_q.key;
    l_write_tcp = tcp_next;
    if (fill_keeps_record) begin
      l_write_key = c1_fill_key_q;
      l_write_tcp = c1_fill_tcp_q;
    end
  end

  // Outputs of C1
  assign c1_finish = c1_valid_q &&
      ((c1_kind_q == KIND_PASS && !c1_held) || c1_update || c1_give_up);
  assign out_push = c1_finish;
  assign c1_back = c1_held || c1_mismatch;
  assign rematch_push = c1_back && !c1_give_up;

  always_comb begin
    out_desc = '0;
    out_desc.desc = c1_op_q.desc;
    out_desc.scan = c1_op_q.scan && !c1_shed_q;
    // A packet the scan policy already left unscanned keeps its own fate
    out_desc.overload = c1_shed_q && c1_op_q.scan;
    out_desc.overload_drop = c1_shed_q && c1_op_q.scan && c1_shed_drop_q;
    if (c1_update) begin
      out_desc.tracked = 1'b1;
      out_desc.flow = c1_record_q;
      out_desc.tcp_case = tcp_case;
      out_desc.carry_in_use = tcp_case == TCP_CASE_IN_ORDER;
      out_desc.carry_out_en = tcp_case != TCP_CASE_NONE && tcp_case != TCP_CASE_RETRANSMIT;
      // The last packet's word may never have been written, so it is masked
      out_desc.pred = pred_valid ? c1_last : '0;
      out_desc.pred_valid = pred_valid;
    end
    rematch_op = c1_op_q;
    if (!c1_held) begin
      rematch_op.rejects[c1_op_q.reject_count] = c1_record_q;
      rematch_op.reject_count = c1_op_q.reject_count + 1'b1;
    end
    packet_write = c1_finish;
    packet_write_index = c1_op_q.desc.id.head;
    packet_write_data = '{
        tracked: c1_update,
        pkt_gen: c1_op_q.desc.id.gen,
        record: c1_record_q,
        way: c1_entry_q[1:0],
        generation: c1_generation,
        tcp: is_tcp,
        seq: seq,
        length: c1_op_q.desc.payload_len
    };
  end

  // Counters of C1
  always_comb begin
    count_pulse = '0;
    count_pulse[CNT_FLOW_HITS] = c1_update && c1_kind_q == KIND_HIT && !c1_op_q.parked;
    count_pulse[CNT_FLOW_FALSE_MATCHES] = c1_mismatch;
    count_pulse[CNT_FLOW_TIMEOUTS] = c1_update && timed_out;
    count_pulse[CNT_FLOW_LOOKUPS] = c1_finish && c1_op_q.tracked;
    count_pulse[CNT_FLOW_OVERLOAD_FORWARD] = c1_finish && c1_shed_q && c1_op_q.scan &&
        !c1_shed_drop_q;
    count_pulse[CNT_FLOW_OVERLOAD_DROP] = c1_finish && c1_shed_q && c1_op_q.scan && c1_shed_drop_q;
    count_pulse[CNT_FLOW_TCP_INIT] = c1_update && tcp_case == TCP_CASE_INIT;
    count_pulse[CNT_FLOW_TCP_IN_ORDER] = c1_update && tcp_case == TCP_CASE_IN_ORDER;
    count_pulse[CNT_TCP_GAP] = c1_update && tcp_case == TCP_CASE_GAP;
    count_pulse[CNT_TCP_OVERLAP] = c1_update && tcp_case == TCP_CASE_OVERLAP;
    count_pulse[CNT_TCP_RETRANSMIT] = c1_update && tcp_case == TCP_CASE_RETRANSMIT;
  end

endmodule
