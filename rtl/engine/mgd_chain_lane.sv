// One lane of the chain and suffix resolver.
//
// At the detect stage we key the pair detector with the previous and current
// chunk IDs and read the key's ranges, so the pair entry reaches the chain
// step fully formed. The step (mgd_chain_step) is the only loop. Outputs are
// looked up afterwards from the states it produced: the output detector with
// the new state, the three suffix detectors with the state before the step
// and the suffix bytes. Their lists, read from banked list memories, become
// the lane's events together with the short-string outputs, in slot order.
module mgd_chain_lane
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,
    // Detect stage
    /* verilator lint_off UNUSEDSIGNAL */  // each stage reads the meta fields it needs
    input scan_meta_t meta_detect,
    input lane_detect_t detect,
    input logic carry_chunk_valid_detect,
    input logic [CHUNK_ADDR_W-1:0] carry_chunk_detect,
    input logic carry_forward_detect,
    input logic [LANE_W-1:0] carry_rotate_detect,
    // Issue stage
    input scan_meta_t meta_issue,
    input logic carry_state_valid_issue,
    input logic [STATE_W-1:0] carry_state_issue,
    input logic carry_forward_issue,
    input logic [LANE_W-1:0] carry_rotate_issue,
    // Saved carries of all four lanes, this one's included
    input lane_carry_t [LANES-1:0] saved_lanes,
    // Result stage
    input scan_meta_t meta_result,
    output lane_carry_t carry_out,
    // Saved carry for a continued flow, the chunk from the detect stage and
    // the state from the step, both registered
    output lane_carry_t saved_carry,
    // List and event stages, events one cycle after the event stage
    input scan_meta_t meta_list,
    input scan_meta_t meta_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_event_t [EVENTS_PER_LANE-1:0] events,
    // Tables
    input table_write_t table_write,
    input logic [SEED_W-1:0] pair_seeds[EPOCHS][MAX_LEVELS],
    input logic [SEED_W-1:0] output_seeds[EPOCHS][MAX_LEVELS],
    input logic [SEED_W-1:0] suffix_seeds[3][EPOCHS][MAX_LEVELS]
);

  localparam int unsigned SUFFIXES = 3;
  localparam int unsigned SHORTS = 3;
  localparam int unsigned RESULT_STAGES = CHAIN_STAGES + STEP_STAGES;
  localparam int unsigned EVENT_STAGES = RESULT_STAGES + LOOKUP_STAGES + LIST_LATENCY;

  typedef struct packed {
    logic epoch;
    logic [31:0] chunk_bytes;
    logic start;
    logic [STATE_W-1:0] one_state;
  } pair_side_t;

  typedef struct packed {
    logic [7:0] first_byte;
    logic short2_hit;
    logic [SHORT2_ADDR_W-1:0] short2_id;
    logic short3_hit;
    logic [SHORT3_ADDR_W-1:0] short3_id;
  } result_side_t;

  function automatic logic fits(input logic valid, input logic [3:0] remaining,
                                input int unsigned bytes);
    return lane_fits(valid, remaining, LANE, bytes);
  endfunction

  // ---------------------------------------------------------------------------
  // Start carry

  // A continued flow starts from the saved carry of the lane at its own
  // stream alignment, else from the job's. The saved carries come from
  // registers in each lane, so this choice is the whole handover.
  logic [LANE_W-1:0] chunk_source;
  logic [LANE_W-1:0] state_source;
  logic start_chunk_valid;
  logic [CHUNK_ADDR_W-1:0] start_chunk;
  logic start_state_valid;
  logic [STATE_W-1:0] start_state;

  assign chunk_source = LANE_W'(LANE) + carry_rotate_detect;
  assign state_source = LANE_W'(LANE) + carry_rotate_issue;
  assign start_chunk_valid = carry_forward_detect ? saved_lanes[chunk_source].last_chunk_valid :
      carry_chunk_valid_detect;
  assign start_chunk = carry_forward_detect ? saved_lanes[chunk_source].last_chunk :
      carry_chunk_detect;
  assign start_state_valid = carry_forward_issue ? saved_lanes[state_source].state_valid :
      carry_state_valid_issue;
  assign start_state = carry_forward_issue ? saved_lanes[state_source].state : carry_state_issue;

  // ---------------------------------------------------------------------------
  // Detect stage, previous chunk

  logic cur_valid_detect;
  logic prev_valid_detect;
  logic [CHUNK_ADDR_W-1:0] prev_id_detect;
  logic prev_valid_next;
  logic [CHUNK_ADDR_W-1:0] prev_id_next;
  logic prev_valid_q;
  logic [CHUNK_ADDR_W-1:0] prev_id_q;

  assign cur_valid_detect = fits(meta_detect.valid, meta_detect.remaining, 4) && detect.chunk_hit;
  assign prev_valid_detect = meta_detect.first ? start_chunk_valid : prev_valid_q;
  assign prev_id_detect = meta_detect.first ? start_chunk : prev_id_q;

  // A miss clears the previous chunk, and a lane with no whole chunk keeps it
  always_comb begin
    if (fits(meta_detect.valid, meta_detect.remaining, 4)) begin
      prev_valid_next = cur_valid_detect;
      prev_id_next = cur_valid_detect ? detect.chunk_id : '0;
    end else begin
      prev_valid_next = prev_valid_detect;
      prev_id_next = prev_valid_detect ? prev_id_detect : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (meta_detect.valid) begin
      prev_valid_q <= prev_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_detect.valid) begin
      prev_id_q <= prev_id_next;
    end
  end

  logic saved_chunk_valid_q;
  logic [CHUNK_ADDR_W-1:0] saved_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_chunk_valid_q <= 1'b0;
    end else if (meta_detect.valid && meta_detect.last && meta_detect.keep) begin
      saved_chunk_valid_q <= prev_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_detect.valid && meta_detect.last && meta_detect.keep) begin
      saved_chunk_q <= prev_id_next;
    end
  end

  assign saved_carry.last_chunk_valid = saved_chunk_valid_q;
  assign saved_carry.last_chunk = saved_chunk_q;

  // ---------------------------------------------------------------------------
  // Pair lookup and ranges

  logic pair_result_valid;
  logic pair_result_hit;
  /* verilator lint_off UNUSEDSIGNAL */  // the entry holds all we need, and its key is compared inside
  logic [PAIR_ADDR_W-1:0] pair_result_addr;
  pair_item_t pair_result_item;
  /* verilator lint_on UNUSEDSIGNAL */
  pair_side_t pair_side_detect;
  pair_side_t pair_side;
  /* verilator lint_off UNUSEDSIGNAL */  // equal to the pair result valid
  logic pair_side_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_tribica_lookup #(
      .ADDR_W  (PAIR_ADDR_W),
      .KEY_BITS(PAIR_KEY_W),
      .ITEM_W  (PAIR_ITEM_W),
      .TABLE_ID(TABLE_PAIR)
  ) u_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(meta_detect.valid && cur_valid_detect && prev_valid_detect),
      .lookup_epoch(meta_detect.epoch),
      .lookup_key  ({detect.chunk_id, prev_id_detect}),
      .result_valid(pair_result_valid),
      .result_hit  (pair_result_hit),
      .result_addr (pair_result_addr),
      .result_item (pair_result_item),
      .table_write (table_write),
      .seeds       (pair_seeds)
  );

  assign pair_side_detect.epoch = meta_detect.epoch;
  assign pair_side_detect.chunk_bytes = detect.chunk_bytes;
  assign pair_side_detect.start = cur_valid_detect && detect.chunk_start;
  assign pair_side_detect.one_state = detect.chunk_state;

  mgd_engine_delay #(
      .DEPTH(PAIR_LATENCY),
      .WIDTH($bits(pair_side_t))
  ) u_pair_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_detect.valid),
      .in_data  (pair_side_detect),
      .out_valid(pair_side_valid),
      .out_data (pair_side)
  );

  // The default is fixed before the step: the two-chunk state of the pair
  // entry, else the one-chunk state of the chunk, else the root.
  logic pair_hit;
  logic default_valid_next;
  logic [STATE_W-1:0] default_state_next;
  logic [RANGE_COUNT_W-1:0] range_count_next;
  logic default_valid_q;
  logic [STATE_W-1:0] default_state_q;
  logic [RANGE_COUNT_W-1:0] range_count_q;
  logic [31:0] chunk_bytes_q;
  logic [RANGES_PER_KEY-1:0][RANGE_W-1:0] range_entries;

  assign pair_hit = pair_result_valid && pair_result_hit;

  always_comb begin
    if (pair_hit && pair_result_item.two_valid) begin
      default_valid_next = 1'b1;
      default_state_next = pair_result_item.two_state;
    end else begin
      default_valid_next = pair_side.start;
      default_state_next = pair_side.start ? pair_side.one_state : '0;
    end
    range_count_next = pair_hit ? pair_result_item.range_count : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      default_valid_q <= 1'b0;
    end else begin
      default_valid_q <= default_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    default_state_q <= default_state_next;
    range_count_q   <= range_count_next;
    chunk_bytes_q   <= pair_side.chunk_bytes;
  end

  mgd_list_memory #(
      .ENTRIES (RANGES),
      .WAYS    (RANGES_PER_KEY),
      .WIDTH   (RANGE_W),
      .TABLE_ID(TABLE_RANGE)
  ) u_ranges (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_valid  (pair_hit && (pair_result_item.range_count != '0)),
      .read_epoch  (pair_side.epoch),
      .read_base   (pair_result_item.range_base),
      .read_entries(range_entries),
      .table_write (table_write)
  );

  // ---------------------------------------------------------------------------
  // Chain step

  logic [RANGES_PER_KEY-1:0] range_valid;
  logic [RANGES_PER_KEY-1:0][STATE_W-1:0] range_lo;
  logic [RANGES_PER_KEY-1:0][STATE_W-1:0] range_hi;
  logic [RANGES_PER_KEY-1:0][STATE_W-1:0] range_target;

  always_comb begin
    for (int i = 0; i < RANGES_PER_KEY; i++) begin
      range_t entry;
      entry = range_entries[i];
      range_valid[i] = (RANGE_COUNT_W'(i) < range_count_q);
      range_lo[i] = entry.lo;
      range_hi[i] = entry.hi;
      range_target[i] = entry.target;
    end
  end

  // Continuation rows into the idle epoch
  logic continuation_write_valid_q;
  logic continuation_write_epoch_q;
  logic [STATE_W-1:0] continuation_write_addr_q;
  logic [CONTINUATION_W-1:0] continuation_write_row_q;
  logic continuation_write_take;

  assign continuation_write_take = table_write.valid &&
      (table_write.table_id == TABLE_CONTINUATION) && (table_write.section == TABLE_SECTION_ITEMS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      continuation_write_valid_q <= 1'b0;
    end else begin
      continuation_write_valid_q <= continuation_write_take;
    end
  end

  always_ff @(posedge clk) begin
    if (continuation_write_take) begin
      continuation_write_epoch_q <= table_write.epoch;
      continuation_write_addr_q  <= table_write.word[STATE_W-1:0];
      continuation_write_row_q   <= table_write.data[CONTINUATION_W-1:0];
    end
  end

  logic result_valid;
  logic result_take;
  logic result_old_valid;
  logic [STATE_W-1:0] result_old;
  logic result_new_valid;
  logic [STATE_W-1:0] result_new;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic result_continued;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STATE_W-1:0] carry_state;

  mgd_chain_step #(
      .STATES (STATES),
      .STATE_W(STATE_W),
      .RANGES (RANGES_PER_KEY),
      .EPOCHS (EPOCHS)
  ) u_step (
      .clk               (clk),
      .rst_n             (rst_n),
      .step_valid        (meta_issue.valid),
      .step_take         (fits(meta_issue.valid, meta_issue.remaining, 4)),
      .step_last         (meta_issue.last),
      .step_keep         (meta_issue.keep),
      .step_epoch        (meta_issue.epoch),
      .step_chunk        (chunk_bytes_q),
      .step_range_valid  (range_valid),
      .step_range_lo     (range_lo),
      .step_range_hi     (range_hi),
      .step_range_target (range_target),
      .step_default_valid(default_valid_q),
      .step_default      (default_state_q),
      .preload           (meta_issue.valid && meta_issue.first),
      .preload_valid     (start_state_valid),
      .preload_state     (start_state),
      .result_valid      (result_valid),
      .result_take       (result_take),
      .result_old_valid  (result_old_valid),
      .result_old        (result_old),
      .result_new_valid  (result_new_valid),
      .result_new        (result_new),
      .result_continued  (result_continued),
      .carry_state       (carry_state),
      .saved_valid       (saved_carry.state_valid),
      .saved_state       (saved_carry.state),
      .write_valid       (continuation_write_valid_q),
      .write_epoch       (continuation_write_epoch_q),
      .write_addr        (continuation_write_addr_q),
      .write_row         (continuation_write_row_q)
  );

  // ---------------------------------------------------------------------------
  // Result stage: carry-out and output lookups

  result_side_t result_side_detect;
  result_side_t result_side;
  /* verilator lint_off UNUSEDSIGNAL */  // equal to the result stage meta valid
  logic result_side_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result_side_detect.first_byte = detect.first_byte;
  assign result_side_detect.short2_hit = detect.short2_hit;
  assign result_side_detect.short2_id = detect.short2_id;
  assign result_side_detect.short3_hit = detect.short3_hit;
  assign result_side_detect.short3_id = detect.short3_id;

  mgd_engine_delay #(
      .DEPTH(RESULT_STAGES),
      .WIDTH($bits(result_side_t))
  ) u_result_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_detect.valid),
      .in_data  (result_side_detect),
      .out_valid(result_side_valid),
      .out_data (result_side)
  );

  // The carry-out leaves straight from registers. The last chunk rides a
  // line of its own that shifts every cycle, with its flag reset so that it
  // is known after reset, and an idle stage carries no chunk.
  logic chunk_flag_q[RESULT_STAGES];
  logic [CHUNK_ADDR_W-1:0] chunk_id_q[RESULT_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RESULT_STAGES; i++) begin
        chunk_flag_q[i] <= 1'b0;
      end
    end else begin
      chunk_flag_q[0] <= meta_detect.valid && prev_valid_next;
      for (int i = 1; i < RESULT_STAGES; i++) begin
        chunk_flag_q[i] <= chunk_flag_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    chunk_id_q[0] <= meta_detect.valid ? prev_id_next : '0;
    for (int i = 1; i < RESULT_STAGES; i++) begin
      chunk_id_q[i] <= chunk_id_q[i-1];
    end
  end

  assign carry_out.state_valid = result_new_valid;
  assign carry_out.state = carry_state;
  assign carry_out.last_chunk_valid = chunk_flag_q[RESULT_STAGES-1];
  assign carry_out.last_chunk = chunk_id_q[RESULT_STAGES-1];

  // Output detector, keyed by the new state
  logic output_result_valid;
  logic output_result_hit;
  /* verilator lint_off UNUSEDSIGNAL */  // the entry holds all we need
  logic [OUTPUT_ADDR_W-1:0] output_result_addr;
  output_item_t output_result_item;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_lookup #(
      .ADDR_W     (OUTPUT_ADDR_W),
      .KEY_BITS   (STATE_W),
      .ITEM_W     (OUTPUT_ITEM_W),
      .TABLE_ID   (TABLE_OUTPUT),
      .ISSUE_DELAY(LOOKUP_STAGES - OUTPUT_LATENCY)
  ) u_output (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (result_valid && result_take && result_new_valid),
      .issue_epoch (meta_result.epoch),
      .issue_key   (result_new),
      .result_valid(output_result_valid),
      .result_hit  (output_result_hit),
      .result_addr (output_result_addr),
      .result_item (output_result_item),
      .table_write (table_write),
      .seeds       (output_seeds)
  );

  // Suffix detectors, keyed by the state before the step and the suffix bytes
  logic suffix_valid_result[SUFFIXES];
  logic [SUFFIX_KEY_W-1:0] suffix_key_result[SUFFIXES];
  logic suffix_result_valid[SUFFIXES];
  logic suffix_result_hit[SUFFIXES];
  suffix_item_t suffix_result_item[SUFFIXES];

  always_comb begin
    logic [SHORT_ID_W-1:0] short_id[SUFFIXES];
    short_id[0] = SHORT_ID_W'(result_side.first_byte);
    short_id[1] = SHORT_ID_W'(result_side.short2_id);
    short_id[2] = SHORT_ID_W'(result_side.short3_id);
    suffix_valid_result[0] = result_valid && result_old_valid &&
        fits(meta_result.valid, meta_result.remaining, 1);
    suffix_valid_result[1] = result_valid && result_old_valid &&
        fits(meta_result.valid, meta_result.remaining, 2) && result_side.short2_hit;
    suffix_valid_result[2] = result_valid && result_old_valid &&
        fits(meta_result.valid, meta_result.remaining, 3) && result_side.short3_hit;
    for (int j = 0; j < SUFFIXES; j++) begin
      suffix_key_result[j] = {short_id[j], result_old};
    end
  end

  for (genvar j = 0; j < SUFFIXES; j++) begin : g_suffix
    localparam table_id_e SUFFIX_TABLE = table_id_e'(4'(TABLE_SUFFIX1) + 4'(j));
    localparam int unsigned ADDR_W = (j == 0) ? SUFFIX1_ADDR_W :
        (j == 1) ? SUFFIX2_ADDR_W : SUFFIX3_ADDR_W;

    /* verilator lint_off UNUSEDSIGNAL */  // the entry holds all we need
    logic [ADDR_W-1:0] result_addr;
    /* verilator lint_on UNUSEDSIGNAL */

    mgd_engine_lookup #(
        .ADDR_W     (ADDR_W),
        .KEY_BITS   (SUFFIX_KEY_W),
        .ITEM_W     (SUFFIX_ITEM_W),
        .TABLE_ID   (SUFFIX_TABLE),
        .ISSUE_DELAY(LOOKUP_STAGES - tribica_latency(ADDR_W))
    ) u_lookup (
        .clk         (clk),
        .rst_n       (rst_n),
        .issue_valid (suffix_valid_result[j]),
        .issue_epoch (meta_result.epoch),
        .issue_key   (suffix_key_result[j]),
        .result_valid(suffix_result_valid[j]),
        .result_hit  (suffix_result_hit[j]),
        .result_addr (result_addr),
        .result_item (suffix_result_item[j]),
        .table_write (table_write),
        .seeds       (suffix_seeds[j])
    );
  end

  // ---------------------------------------------------------------------------
  // List stage

  logic state_list_hit;
  logic [STATE_LIST_COUNT_W-1:0] state_count_q;
  logic [STATE_LIST_MAX-1:0][LIST_ENTRY_W-1:0] state_entries;
  logic [SUFFIX_LIST_COUNT_W-1:0] suffix_count_q[SUFFIXES];
  logic [SUFFIX_LIST_MAX-1:0][LIST_ENTRY_W-1:0] suffix_entries[SUFFIXES];

  assign state_list_hit = output_result_valid && output_result_hit;

  always_ff @(posedge clk) begin
    state_count_q <= state_list_hit ? output_result_item.list_count : '0;
  end

  mgd_list_memory #(
      .ENTRIES (STATE_LIST_ENTRIES),
      .WAYS    (STATE_LIST_MAX),
      .WIDTH   (LIST_ENTRY_W),
      .TABLE_ID(TABLE_STATE_LIST)
  ) u_state_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_valid  (state_list_hit && (output_result_item.list_count != '0)),
      .read_epoch  (meta_list.epoch),
      .read_base   (output_result_item.list_base),
      .read_entries(state_entries),
      .table_write (table_write)
  );

  for (genvar j = 0; j < SUFFIXES; j++) begin : g_suffix_list
    localparam table_id_e LIST_TABLE = table_id_e'(4'(TABLE_SUFFIX1_LIST) + 4'(j));
    localparam int unsigned LIST_ADDR_W = (j == 0) ? SUFFIX1_LIST_ADDR_W :
        (j == 1) ? SUFFIX2_LIST_ADDR_W : SUFFIX3_LIST_ADDR_W;

    logic list_hit;

    assign list_hit = suffix_result_valid[j] && suffix_result_hit[j];

    always_ff @(posedge clk) begin
      suffix_count_q[j] <= list_hit ? suffix_result_item[j].list_count : '0;
    end

    mgd_list_memory #(
        .ENTRIES (1 << LIST_ADDR_W),
        .WAYS    (SUFFIX_LIST_MAX),
        .WIDTH   (LIST_ENTRY_W),
        .TABLE_ID(LIST_TABLE)
    ) u_list (
        .clk         (clk),
        .rst_n       (rst_n),
        .read_valid  (list_hit && (suffix_result_item[j].list_count != '0)),
        .read_epoch  (meta_list.epoch),
        .read_base   (suffix_result_item[j].list_base[LIST_ADDR_W-1:0]),
        .read_entries(suffix_entries[j]),
        .table_write (table_write)
    );
  end

  // ---------------------------------------------------------------------------
  // Event stage

  sig_out_t [SHORTS-1:0] shorts_detect;
  sig_out_t [SHORTS-1:0] shorts_event;
  /* verilator lint_off UNUSEDSIGNAL */  // equal to the event stage meta valid
  logic shorts_event_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    shorts_detect[0] = detect.short1_out;
    shorts_detect[0].valid = detect.short1_out.valid &&
        fits(meta_detect.valid, meta_detect.remaining, 1);
    shorts_detect[1] = detect.short2_out;
    shorts_detect[2] = detect.short3_out;
  end

  mgd_engine_delay #(
      .DEPTH(EVENT_STAGES),
      .WIDTH(SHORTS * SIG_OUT_W)
  ) u_shorts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_detect.valid),
      .in_data  (shorts_detect),
      .out_valid(shorts_event_valid),
      .out_data (shorts_event)
  );

  // An occurrence that ends in the carried bytes belongs to the previous packet
  logic [PKT_LEN_W-1:0] end_offset[1:LANES];
  logic end_inside[1:LANES];

  for (genvar k = 1; k <= LANES; k++) begin : g_end
    logic [PKT_LEN_W-1:0] stream_end;
    assign stream_end = meta_event.position + PKT_LEN_W'(LANE + k);
    assign end_inside[k] = meta_event.valid && (stream_end > PKT_LEN_W'(meta_event.carry_count));
    assign end_offset[k] = stream_end - PKT_LEN_W'(meta_event.carry_count);
  end

  // An idle slot carries offset zero. The slots of one list share their
  // offset, and synthesis had joined their registers into one that drove
  // the ports of every slot. Masking with each slot's valid bit keeps them
  // apart.
  function automatic lane_event_t make_event(input logic valid, input logic [SIG_ID_W-1:0] sig,
                                             input rule_t rule, input logic [PKT_LEN_W-1:0] offset);
    lane_event_t lane_event;
    lane_event.valid = valid;
    lane_event.rule = rule;
    lane_event.evt.sig = sig;
    lane_event.evt.end_offset = valid ? offset : '0;
    return lane_event;
  endfunction

  lane_event_t [EVENTS_PER_LANE-1:0] events_next;

  always_comb begin
    for (int k = 1; k <= SHORTS; k++) begin
      events_next[SLOT_SHORT1+k-1] = make_event(
        shorts_event[k-1].valid && end_inside[k],
        shorts_event[k-1].sig,
        shorts_event[k-1].rule,
        end_offset[k]
      );
    end

    for (int j = 0; j < SUFFIXES; j++) begin
      for (int i = 0; i < SUFFIX_LIST_MAX; i++) begin
        list_entry_t entry;
        entry = suffix_entries[j][i];
        events_next[SLOT_SUFFIX+j*SUFFIX_LIST_MAX+i] = make_event(
          (SUFFIX_LIST_COUNT_W'(i) < suffix_count_q[j]) && end_inside[j+1],
          entry.sig,
          entry.rule,
          end_offset[j+1]
        );
      end
    end

    for (int i = 0; i < STATE_LIST_MAX; i++) begin
      list_entry_t entry;
      entry = state_entries[i];
      events_next[SLOT_STATE+i] = make_event(
        (STATE_LIST_COUNT_W'(i) < state_count_q) && end_inside[4],
        entry.sig,
        entry.rule,
        end_offset[4]
      );
    end
  end

  // Event register, valid bits reset and payload not
  logic [EVENTS_PER_LANE-1:0] events_valid_q;
  event_t events_evt_q[EVENTS_PER_LANE];
  rule_t events_rule_q[EVENTS_PER_LANE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_valid_q <= '0;
    end else begin
      for (int i = 0; i < EVENTS_PER_LANE; i++) begin
        events_valid_q[i] <= events_next[i].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < EVENTS_PER_LANE; i++) begin
      events_evt_q[i]  <= events_next[i].evt;
      events_rule_q[i] <= events_next[i].rule;
    end
  end

  always_comb begin
    for (int i = 0; i < EVENTS_PER_LANE; i++) begin
      events[i].valid = events_valid_q[i];
      events[i].evt   = events_evt_q[i];
      events[i].rule  = events_rule_q[i];
    end
  end

endmodule
