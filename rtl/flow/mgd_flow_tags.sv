// Tag rows and tag stage of the context cache. The valid bit and tag of
// every way sit in RAMs of one word per set, read as a row of four ways,
// with a copy of the rows for each reader. The tag stage reads the row of
// the next op a cycle ahead and keeps the head op's four ways in a register
// that takes every update of its set, so C0 decides from registers only. The
// rows have no reset and are written invalid after reset, one set a cycle,
// before ready rises. Every reader reads only with a valid request, so no
// row is read at an unknown set.
module mgd_flow_tags
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    output logic                                           ready,
    // Head op and the op behind it
    input  logic                                           in_valid,
    input  logic                                           head_needs_row,
    input  logic      [   FLOW_SET_W-1:0]                  stay_set,
    input  logic                                           in_next_valid,
    input  logic      [   FLOW_SET_W-1:0]                  in_next_set,
    input  logic                                           in_queued_valid,
    input  logic      [   FLOW_SET_W-1:0]                  in_queued_set,
    input  logic                                           in_take,
    output logic                                           tag_valid_q,
    output logic      [   FLOW_SET_W-1:0]                  tag_set_q,
    output set_ways_t                                      head_q,
    // C0 allocation and install
    input  logic                                           allocate,
    input  logic                                           allocate_miss,
    input  logic      [      ENTRY_W-1:0]                  allocate_entry,
    input  logic      [        TAG_W-1:0]                  allocate_tag,
    input  logic                                           install,
    input  logic      [      ENTRY_W-1:0]                  install_entry,
    // Other updates of the per-way bits
    input  logic                                           take_fill,
    input  logic      [      ENTRY_W-1:0]                  fill_entry,
    input  logic                                           drain_done,
    input  logic      [      ENTRY_W-1:0]                  drain_entry,
    input  logic                                           c1_write,
    input  logic      [      ENTRY_W-1:0]                  c1_write_entry,
    input  logic                                           notice_dec,
    input  logic      [      ENTRY_W-1:0]                  notice_entry,
    input  logic                                           set_flag,
    input  logic      [      ENTRY_W-1:0]                  set_entry,
    input  logic                                           carry_write,
    input  logic      [      ENTRY_W-1:0]                  carry_write_entry,
    // Late writes of C0 to the per-entry bits
    input  logic                                           late_valid,
    input  logic                                           late_fresh,
    input  logic                                           late_allocate,
    input  logic                                           late_miss,
    input  logic      [      ENTRY_W-1:0]                  late_entry,
    // Per-entry state
    input  logic      [      ENTRIES-1:0]                  dirty_q,
    input  logic      [      ENTRIES-1:0]                  pending_q,
    input  logic      [      ENTRIES-1:0]                  carry_ok_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only zero and one are told apart
    input  logic      [      ENTRIES-1:0][IN_FLIGHT_W-1:0] in_flight_q,
    /* verilator lint_on UNUSEDSIGNAL */
    // Aging sweep
    input  logic      [      ENTRY_W-1:0]                  age_entry,
    input  logic                                           age_free,
    output tag_row_t                                       age_row,
    // Carry lookup, requested a cycle ahead
    input  logic                                           carry_lookahead_valid,
    input  logic      [   FLOW_SET_W-1:0]                  carry_lookahead_set,
    input  logic      [FLOW_RECORD_W-1:0]                  carry_lookup_record,
    output logic                                           carry_lookup_hit,
    output logic      [      ENTRY_W-1:0]                  carry_lookup_entry,
    output logic                                           carry_read_ok,
    // Table sweep
    input  logic                                           sweep_query_valid,
    input  logic      [FLOW_RECORD_W-1:0]                  sweep_query,
    output logic                                           sweep_cached
);

  localparam int unsigned TAG_READERS = 4;
  localparam int unsigned READ_TAG_STAGE = 0;
  localparam int unsigned READ_CARRY = 1;
  localparam int unsigned READ_AGE = 2;
  localparam int unsigned READ_SWEEP = 3;

  // Clear after reset
  logic clear_active_q;
  logic [FLOW_SET_W-1:0] clear_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b1;
      clear_set_q <= '0;
    end else if (clear_active_q) begin
      clear_set_q <= clear_set_q + 1'b1;
      if (clear_set_q == FLOW_SET_W'(FLOW_SETS - 1)) begin
        clear_active_q <= 1'b0;
      end
    end
  end

  assign ready = !clear_active_q;

  // Row RAMs, one copy per reader with the same writes. Each way of a row is
  // a RAM of its own, so a write changes one way and leaves the others as
  // they are. A read in the cycle of a write returns the old row, so the
  // write of the cycle before is forwarded into every read.
  localparam int unsigned WAY_TAG_W = $bits(way_tag_t);

  logic [FLOW_WAYS-1:0] tag_write;
  logic [FLOW_SET_W-1:0] tag_write_set;
  way_tag_t tag_write_data;
  logic [FLOW_WAYS-1:0] tag_last_q;
  logic [FLOW_SET_W-1:0] tag_last_set_q;
  way_tag_t tag_last_data_q;
  logic [TAG_READERS-1:0] tag_read;
  logic [TAG_READERS-1:0] tag_read_q;
  logic [FLOW_SET_W-1:0] tag_read_set[TAG_READERS];
  logic [FLOW_SET_W-1:0] tag_read_set_q[TAG_READERS];
  tag_row_t tag_read_row[TAG_READERS];

  for (genvar reader = 0; reader < TAG_READERS; reader++) begin : g_rows
    for (genvar way = 0; way < FLOW_WAYS; way++) begin : g_way
      logic [WAY_TAG_W-1:0] read_raw;

      mgd_ram_1r1w #(
          .DEPTH(FLOW_SETS),
          .WIDTH(WAY_TAG_W)
      ) u_rows (
          .clk       (clk),
          .rst_n     (rst_n),
          .read_en   (tag_read[reader]),
          .read_addr (tag_read_set[reader]),
          .read_data (read_raw),
          .write_en  (tag_write[way]),
          .write_addr(tag_write_set),
          .write_data(tag_write_data)
      );

      assign tag_read_row[reader][way] =
          (tag_last_q[way] && tag_last_set_q == tag_read_set_q[reader]) ?
          tag_last_data_q : way_tag_t'(read_raw);
    end

    always_ff @(posedge clk) begin
      tag_read_set_q[reader] <= tag_read_set[reader];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_last_q <= '0;
      tag_read_q <= '0;
    end else begin
      tag_last_q <= tag_write;
      tag_read_q <= tag_read;
    end
  end

  always_ff @(posedge clk) begin
    tag_last_set_q  <= tag_write_set;
    tag_last_data_q <= tag_write_data;
  end

  // Writes: the clear of every way, C0's allocation of its victim way, or
  // the aging sweep's free. C0 writes only with an op in I2 and the aging
  // sweep only without one, so the set and data are picked by the op in I2,
  // which keeps the aging sweep's late decision off the write address.
  always_comb begin
    tag_write = '1;
    tag_write_set = clear_set_q;
    tag_write_data = '0;
    if (!clear_active_q) begin
      tag_write = '0;
      if (allocate) begin
        tag_write[allocate_entry[1:0]] = 1'b1;
      end
      if (age_free) begin
        tag_write[age_entry[1:0]] = 1'b1;
      end
      tag_write_set = in_valid ? allocate_entry[ENTRY_W-1:2] : age_entry[ENTRY_W-1:2];
      if (in_valid) begin
        tag_write_data = '{valid: 1'b1, tag: allocate_tag};
      end
    end
  end

  // Aging sweep, carry lookup and table sweep. The aging sweep's entry is
  // reset, so its reader runs in every cycle.
  assign tag_read[READ_AGE] = 1'b1;
  assign tag_read[READ_CARRY] = carry_lookahead_valid;
  assign tag_read[READ_SWEEP] = sweep_query_valid;
  assign tag_read_set[READ_AGE] = age_entry[ENTRY_W-1:2];
  assign tag_read_set[READ_CARRY] = carry_lookahead_set;
  assign tag_read_set[READ_SWEEP] = sweep_query[FLOW_SET_W-1:0];
  assign age_row = tag_read_row[READ_AGE];

  // The carry-written bit is read for all four ways beside the tag compare,
  // because the side path reads the array at the entry it finds
  always_comb begin
    carry_lookup_hit   = 1'b0;
    carry_lookup_entry = {carry_lookup_record[FLOW_SET_W-1:0], 2'd0};
    carry_read_ok      = 1'b0;
    for (int way = 0; way < FLOW_WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = {carry_lookup_record[FLOW_SET_W-1:0], 2'(way)};
      if (tag_read_q[READ_CARRY] && tag_read_row[READ_CARRY][way].valid &&
          tag_read_row[READ_CARRY][way].tag == carry_lookup_record[FLOW_RECORD_W-1:FLOW_SET_W]) begin
        carry_lookup_hit   = 1'b1;
        carry_lookup_entry = entry;
        carry_read_ok      = carry_ok_q[entry];
      end
    end
  end

  logic [FLOW_RECORD_W-1:0] sweep_query_q;

  always_ff @(posedge clk) begin
    sweep_query_q <= sweep_query;
  end

  always_comb begin
    sweep_cached = 1'b0;
    for (int way = 0; way < FLOW_WAYS; way++) begin
      if (tag_read_q[READ_SWEEP] && (tag_read_row[READ_SWEEP][way].valid ||
           pending_q[{sweep_query_q[FLOW_SET_W-1:0], 2'(way)}]) &&
          tag_read_row[READ_SWEEP][way].tag == sweep_query_q[FLOW_RECORD_W-1:FLOW_SET_W]) begin
        sweep_cached = 1'b1;
      end
    end
  end

  // This cycle's updates, applied to a set in the order the flops take them
  typedef struct packed {
    logic allocate;
    logic allocate_miss;
    logic [ENTRY_W-1:0] allocate_entry;
    logic [TAG_W-1:0] allocate_tag;
    logic install;
    logic [ENTRY_W-1:0] install_entry;
    logic fill;
    logic [ENTRY_W-1:0] fill_entry;
    logic drain;
    logic [ENTRY_W-1:0] drain_entry;
    logic age_free;
    logic [ENTRY_W-1:0] age_entry;
    logic c1_write;
    logic c1_idle_after;
    logic [ENTRY_W-1:0] c1_write_entry;
    logic notice;
    logic notice_idle_after;
    logic [ENTRY_W-1:0] notice_entry;
    logic set_flag;
    logic [ENTRY_W-1:0] set_entry;
    logic carry_write;
    logic [ENTRY_W-1:0] carry_write_entry;
  } updates_t;

  updates_t updates;

  always_comb begin
    updates = '{
        allocate: allocate,
        allocate_miss: allocate_miss,
        allocate_entry: allocate_entry,
        allocate_tag: allocate_tag,
        install: install,
        install_entry: install_entry,
        fill: take_fill,
        fill_entry: fill_entry,
        drain: drain_done,
        drain_entry: drain_entry,
        age_free: age_free,
        age_entry: age_entry,
        c1_write: c1_write,
        c1_idle_after: in_flight_q[c1_write_entry] == 0 && notice_dec &&
            notice_entry == c1_write_entry,
        c1_write_entry: c1_write_entry,
        notice: notice_dec,
        notice_idle_after: in_flight_q[notice_entry] == 1,
        notice_entry: notice_entry,
        set_flag: set_flag,
        set_entry: set_entry,
        carry_write: carry_write,
        carry_write_entry: carry_write_entry
    };
  end

  function automatic set_ways_t ways_updated(input logic [FLOW_SET_W-1:0] set,
                                             input set_ways_t ways, input updates_t update);
    set_ways_t next;
    next = ways;
    for (int way = 0; way < FLOW_WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = {set, 2'(way)};
      if (update.allocate && update.allocate_entry == entry) begin
        next.valid[way] = 1'b1;
        next.pending[way] = update.allocate_miss;
        next.dirty[way] = !update.allocate_miss;
        next.tag[way] = update.allocate_tag;
      end
      if (update.install && update.install_entry == entry) begin
        next.dirty[way] = 1'b1;
      end
      if (update.fill && update.fill_entry == entry) begin
        next.dirty[way] = 1'b0;
      end
      if (update.drain && update.drain_entry == entry) begin
        next.pending[way] = 1'b0;
      end
      if (update.age_free && update.age_entry == entry) begin
        next.valid[way] = 1'b0;
      end
      if (update.c1_write && update.c1_write_entry == entry) begin
        next.dirty[way] = 1'b1;
        next.idle[way]  = update.c1_idle_after;
      end else if (update.notice && update.notice_entry == entry) begin
        next.idle[way] = update.notice_idle_after;
      end
      if (update.set_flag && update.set_entry == entry) begin
        next.dirty[way] = 1'b1;
      end
      if (update.carry_write && update.carry_write_entry == entry) begin
        next.dirty[way] = 1'b1;
      end
    end
    return next;
  endfunction

  // Tag stage. The read port normally reads the set of the op behind the
  // head. The head op takes the port when its row is in no register, as
  // after a displacement moves on to another entry.
  logic read_valid_q;
  logic read_for_head_q;
  logic head_reread;
  set_ways_t read_ways;
  logic behind_valid_q;
  logic [FLOW_SET_W-1:0] behind_set_q;
  set_ways_t behind_q;

  assign head_reread = head_needs_row && !(tag_valid_q && tag_set_q == stay_set) &&
      !(behind_valid_q && behind_set_q == stay_set) &&
      !(read_valid_q && tag_read_set_q[READ_TAG_STAGE] == stay_set);
  assign tag_read[READ_TAG_STAGE] = !clear_active_q && (head_reread || in_next_valid);
  assign read_valid_q = tag_read_q[READ_TAG_STAGE];
  assign tag_read_set[READ_TAG_STAGE] = head_reread ? stay_set : in_next_set;

  // The per-entry bits are read by the registered set number. C0's own
  // allocation reaches the flops a cycle after the head register took it,
  // so it is forwarded here.
  always_comb begin
    for (int way = 0; way < FLOW_WAYS; way++) begin
      logic [ENTRY_W-1:0] entry;
      entry = {tag_read_set_q[READ_TAG_STAGE], 2'(way)};
      read_ways.valid[way] = tag_read_row[READ_TAG_STAGE][way].valid;
      read_ways.tag[way] = tag_read_row[READ_TAG_STAGE][way].tag;
      read_ways.dirty[way] = dirty_q[entry];
      read_ways.pending[way] = pending_q[entry];
      read_ways.idle[way] = in_flight_q[entry] == 0;
      if (late_allocate && late_entry == entry) begin
        read_ways.dirty[way]   = !late_miss;
        read_ways.pending[way] = late_miss;
      end
      if (late_valid && late_fresh && late_entry == entry) begin
        read_ways.dirty[way] = 1'b1;
      end
    end
  end

  // Candidates for the head register: the head's own set if it stays, and
  // the set of the op in I2's second slot, which becomes the head's when the
  // head is taken. With no op in that slot the register keeps its set. The
  // op that I1 hands on is picked too late in the cycle to steer the copy, so
  // it finds its row in the read register a cycle later, or at once in the
  // kept register when it shares the set of the op before it.
  logic [FLOW_SET_W-1:0] copy_set[2];
  set_ways_t head_kept;
  set_ways_t behind_kept;
  set_ways_t read_kept;
  set_ways_t copy_ways[2];
  logic [1:0] copy_ready;
  logic head_keep;

  assign copy_set[0] = stay_set;
  assign copy_set[1] = in_queued_set;
  assign head_keep   = !in_valid || (in_take && !in_queued_valid);
  assign head_kept   = ways_updated(tag_set_q, head_q, updates);
  assign behind_kept = ways_updated(behind_set_q, behind_q, updates);
  assign read_kept   = ways_updated(tag_read_set_q[READ_TAG_STAGE], read_ways, updates);

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      copy_ready[copy] = 1'b1;
      if (tag_valid_q && tag_set_q == copy_set[copy]) begin
        copy_ways[copy] = head_kept;
      end else if (behind_valid_q && behind_set_q == copy_set[copy]) begin
        copy_ways[copy] = behind_kept;
      end else begin
        copy_ways[copy]  = read_kept;
        copy_ready[copy] = read_valid_q && tag_read_set_q[READ_TAG_STAGE] == copy_set[copy];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_for_head_q <= 1'b0;
      tag_valid_q <= 1'b0;
      behind_valid_q <= 1'b0;
    end else begin
      read_for_head_q <= head_reread;
      if (!head_keep) begin
        tag_valid_q <= copy_ready[in_take];
      end
      if (read_valid_q && !read_for_head_q) begin
        behind_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_keep) begin
      head_q <= head_kept;
    end else begin
      tag_set_q <= copy_set[in_take];
      head_q <= copy_ways[in_take];
    end
    if (read_valid_q && !read_for_head_q) begin
      behind_set_q <= tag_read_set_q[READ_TAG_STAGE];
      behind_q <= read_kept;
    end else begin
      behind_q <= behind_kept;
    end
  end

endmodule
