// One lane of the chain and suffix resolver.
//
// At the detect stage the lane keys the pair detector with its previous and
// current chunk IDs, and the suffix detectors with its previous chunk ID and
// the short IDs. When those results arrive the chain state takes its one-cycle
// step, the only loop in the lane, in which the state register is compared
// with all eight slot ranges at once and the first exception that holds it
// gives the next state. Output ranges are compared one stage later against
// registered copies of the old and new state, and each slot becomes one event
// in scan order.
module mgd_chain_lane
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned SLICE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    // Detect stage
    /* verilator lint_off UNUSEDSIGNAL */  // the detect stage reads only the lane fields
    input scan_meta_t meta_detect,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_detect_t detect,
    input logic carry_chunk_valid_detect,
    input logic [CHUNK_ADDR_W-1:0] carry_chunk_detect,
    // Chain step stage
    /* verilator lint_off UNUSEDSIGNAL */  // the step stage reads only the framing bits
    input scan_meta_t meta_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [STATE_W-1:0] carry_state_step,
    output lane_carry_t carry_out,
    // Compare stage
    /* verilator lint_off UNUSEDSIGNAL */  // the compare stage needs no framing bits
    input scan_meta_t meta_compare,
    /* verilator lint_on UNUSEDSIGNAL */
    // Events, one stage after compare
    output lane_event_t [EVENTS_PER_LANE-1:0] events,
    // Tables
    input table_write_t table_write,
    input logic [SEED_W-1:0] pair_seeds[EPOCHS][MAX_LEVELS],
    input logic [SEED_W-1:0] suffix_seeds[3][EPOCHS][MAX_LEVELS]
);

  localparam int unsigned SUFFIXES = 3;
  localparam int unsigned DETECT_OUTS = 4;

  typedef struct packed {
    logic cur_fits;
    logic cur_valid;
    logic cur_first;
    logic [CHUNK_ADDR_W-1:0] cur_id;
    logic prev_valid;
    logic [CHUNK_ADDR_W-1:0] prev_id;
  } step_info_t;

  typedef struct packed {
    logic epoch;
    logic [SUFFIX_KEY_W-1:0] key;
  } suffix_issue_t;

  // ---------------------------------------------------------------------------
  // Detect stage, previous chunk and lookup keys

  logic fits_detect[1:LANES];
  logic cur_valid_detect;
  logic prev_valid_detect;
  logic [CHUNK_ADDR_W-1:0] prev_id_detect;
  logic prev_valid_q;
  logic [CHUNK_ADDR_W-1:0] prev_id_q;

  for (genvar k = 1; k <= LANES; k++) begin : g_fits_detect
    assign fits_detect[k] = lane_fits(meta_detect.valid, meta_detect.remaining, LANE, k);
  end

  assign cur_valid_detect = fits_detect[4] && detect.chunk_hit;
  assign prev_valid_detect = meta_detect.first ? carry_chunk_valid_detect : prev_valid_q;
  assign prev_id_detect = meta_detect.first ? carry_chunk_detect : prev_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (meta_detect.valid) begin
      prev_valid_q <= fits_detect[4] ? cur_valid_detect : prev_valid_detect;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_detect.valid) begin
      if (fits_detect[4]) begin
        prev_id_q <= cur_valid_detect ? detect.chunk_id : '0;
      end else begin
        prev_id_q <= prev_id_detect;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pair lookup

  logic pair_issue_valid;
  logic [PAIR_KEY_W:0] pair_issue_data;
  logic pair_result_valid;
  logic pair_result_hit;
  /* verilator lint_off UNUSEDSIGNAL */  // the item holds all we need, and its key is compared inside
  logic [PAIR_ADDR_W-1:0] pair_result_addr;
  pair_item_t pair_result_item;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_delay #(
      .DEPTH(CHAIN_STAGES - PAIR_LATENCY),
      .WIDTH(PAIR_KEY_W + 1)
  ) u_pair_issue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cur_valid_detect && prev_valid_detect),
      .in_data  ({meta_detect.epoch, detect.chunk_id, prev_id_detect}),
      .out_valid(pair_issue_valid),
      .out_data (pair_issue_data)
  );

  mgd_tribica_lookup #(
      .ADDR_W  (PAIR_ADDR_W),
      .KEY_BITS(PAIR_KEY_W),
      .ITEM_W  (PAIR_ITEM_W),
      .TABLE_ID(TABLE_PAIR)
  ) u_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(pair_issue_valid),
      .lookup_epoch(pair_issue_data[PAIR_KEY_W]),
      .lookup_key  (pair_issue_data[PAIR_KEY_W-1:0]),
      .result_valid(pair_result_valid),
      .result_hit  (pair_result_hit),
      .result_addr (pair_result_addr),
      .result_item (pair_result_item),
      .table_write (table_write),
      .seeds       (pair_seeds)
  );

  // ---------------------------------------------------------------------------
  // Suffix lookups, keyed by the previous chunk and the suffix bytes

  logic suffix_valid_detect[SUFFIXES];
  suffix_issue_t suffix_issue_detect[SUFFIXES];
  logic suffix_issue_valid[SUFFIXES];
  suffix_issue_t suffix_issue[SUFFIXES];
  logic suffix_result_valid[SUFFIXES];
  logic suffix_result_hit[SUFFIXES];
  /* verilator lint_off UNUSEDSIGNAL */  // stored keys are compared inside the lookup
  suffix_item_t suffix_result_item[SUFFIXES];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    suffix_valid_detect[0] = prev_valid_detect && fits_detect[1];
    suffix_valid_detect[1] = prev_valid_detect && fits_detect[2] && detect.short2_hit;
    suffix_valid_detect[2] = prev_valid_detect && fits_detect[3] && detect.short3_hit;
    suffix_issue_detect[0].key = {SHORT3_ADDR_W'(detect.first_byte), prev_id_detect};
    suffix_issue_detect[1].key = {SHORT3_ADDR_W'(detect.short2_id), prev_id_detect};
    suffix_issue_detect[2].key = {SHORT3_ADDR_W'(detect.short3_id), prev_id_detect};
    for (int j = 0; j < SUFFIXES; j++) begin
      suffix_issue_detect[j].epoch = meta_detect.epoch;
    end
  end

  for (genvar j = 0; j < SUFFIXES; j++) begin : g_suffix
    localparam table_id_e SUFFIX_TABLE = table_id_e'(4'(TABLE_SUFFIX1) + 4'(j));
    /* verilator lint_off UNUSEDSIGNAL */  // the item holds all we need
    logic [SUFFIX_ADDR_W-1:0] result_addr;
    /* verilator lint_on UNUSEDSIGNAL */

    mgd_engine_delay #(
        .DEPTH(CHAIN_STAGES - SUFFIX_LATENCY),
        .WIDTH($bits(suffix_issue_t))
    ) u_issue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (suffix_valid_detect[j]),
        .in_data  (suffix_issue_detect[j]),
        .out_valid(suffix_issue_valid[j]),
        .out_data (suffix_issue[j])
    );

    mgd_tribica_lookup #(
        .ADDR_W  (SUFFIX_ADDR_W),
        .KEY_BITS(SUFFIX_KEY_W),
        .ITEM_W  (SUFFIX_ITEM_W),
        .TABLE_ID(SUFFIX_TABLE)
    ) u_lookup (
        .clk         (clk),
        .rst_n       (rst_n),
        .lookup_valid(suffix_issue_valid[j]),
        .lookup_epoch(suffix_issue[j].epoch),
        .lookup_key  (suffix_issue[j].key),
        .result_valid(suffix_result_valid[j]),
        .result_hit  (suffix_result_hit[j]),
        .result_addr (result_addr),
        .result_item (suffix_result_item[j]),
        .table_write (table_write),
        .seeds       (suffix_seeds[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Detect stage to step and compare stages

  step_info_t step_info_detect;
  step_info_t step_info;
  /* verilator lint_off UNUSEDSIGNAL */  // equal to the step stage meta valid
  logic step_info_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  sig_out_t [DETECT_OUTS-1:0] outs_detect;
  sig_out_t [DETECT_OUTS-1:0] outs_compare;
  logic outs_compare_valid;

  always_comb begin
    step_info_detect.cur_fits = fits_detect[4];
    step_info_detect.cur_valid = cur_valid_detect;
    step_info_detect.cur_first = detect.chunk_first;
    step_info_detect.cur_id = cur_valid_detect ? detect.chunk_id : '0;
    step_info_detect.prev_valid = prev_valid_detect;
    step_info_detect.prev_id = prev_id_detect;

    // Short 1, short 2, short 3, chunk
    outs_detect[0] = detect.short1_out;
    outs_detect[0].valid = detect.short1_out.valid && fits_detect[1];
    outs_detect[1] = detect.short2_out;
    outs_detect[2] = detect.short3_out;
    outs_detect[3] = detect.chunk_out;
  end

  mgd_engine_delay #(
      .DEPTH(CHAIN_STAGES),
      .WIDTH($bits(step_info_t))
  ) u_step_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_detect.valid),
      .in_data  (step_info_detect),
      .out_valid(step_info_valid),
      .out_data (step_info)
  );

  mgd_engine_delay #(
      .DEPTH(CHAIN_STAGES + 1),
      .WIDTH(DETECT_OUTS * SIG_OUT_W),
      .RING_START(SLICE_INDEX)
  ) u_outs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (meta_detect.valid),
      .in_data  (outs_detect),
      .out_valid(outs_compare_valid),
      .out_data (outs_compare)
  );

  // ---------------------------------------------------------------------------
  // Chain step

  logic [STATE_W-1:0] state_q;
  logic [STATE_W-1:0] state_old;
  logic [STATE_W-1:0] state_step;
  logic [STATE_W-1:0] state_one;
  logic [STATE_W-1:0] state_chosen;
  logic [PAIR_SLOTS-1:0] exception_hit;
  logic [STATE_W-1:0] exception_target[PAIR_SLOTS];
  logic pair_hit;
  logic step_take;

  assign state_old = meta_step.first ? carry_state_step : state_q;
  assign pair_hit  = pair_result_valid && pair_result_hit;
  assign step_take = meta_step.valid && step_info.cur_fits;
  assign state_one = step_info.cur_first ? STATE_W'(step_info.cur_id) : STATE_ROOT;

  // Every slot compares and adds in parallel, and the first hit wins
  always_comb begin
    for (int s = 0; s < PAIR_SLOTS; s++) begin
      pair_slot_t slot;
      pair_exception_t exception;
      slot = pair_result_item.slots[s];
      exception = slot.payload[$bits(pair_exception_t)-1:0];
      exception_hit[s] = slot.valid && !slot.is_output && (slot.lo <= state_old) &&
          (state_old <= slot.hi);
      exception_target[s] = exception.relative ? state_old + exception.target : exception.target;
    end
    state_chosen = pair_result_item.default_state;
    for (int s = PAIR_SLOTS - 1; s >= 0; s--) begin
      if (exception_hit[s]) begin
        state_chosen = exception_target[s];
      end
    end
  end

  always_comb begin
    if (!step_info.cur_valid) begin
      state_step = STATE_ROOT;
    end else if ((state_old == STATE_ROOT) || !step_info.prev_valid || !pair_hit) begin
      state_step = state_one;
    end else begin
      state_step = state_chosen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_ROOT;
    end else if (meta_step.valid) begin
      state_q <= step_take ? state_step : state_old;
    end
  end

  // Last chunk after each step. In the cycle after a packet's last step this
  // register and the state register hold the lane's carry-out.
  logic last_chunk_valid_q;
  logic [CHUNK_ADDR_W-1:0] last_chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_chunk_valid_q <= 1'b0;
    end else if (meta_step.valid) begin
      last_chunk_valid_q <= step_info.cur_fits ? step_info.cur_valid : step_info.prev_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_step.valid) begin
      last_chunk_q <= step_info.cur_fits ? step_info.cur_id : step_info.prev_id;
    end
  end

  assign carry_out.state = state_q;
  assign carry_out.last_chunk_valid = last_chunk_valid_q;
  assign carry_out.last_chunk = last_chunk_q;

  // ---------------------------------------------------------------------------
  // Compare stage registers

  logic [STATE_W-1:0] state_old_q;
  logic [STATE_W-1:0] state_new_q;
  logic pair_hit_q;
  pair_slot_t [PAIR_SLOTS-1:0] pair_slots_q;
  logic suffix_hit_q[SUFFIXES];
  suffix_slot_t [SUFFIX_SLOTS-1:0] suffix_slots_q[SUFFIXES];

  always_ff @(posedge clk) begin
    if (meta_step.valid) begin
      state_old_q  <= state_old;
      state_new_q  <= state_step;
      pair_hit_q   <= pair_hit && step_take;
      pair_slots_q <= pair_result_item.slots;
      for (int j = 0; j < SUFFIXES; j++) begin
        suffix_hit_q[j]   <= suffix_result_valid[j] && suffix_result_hit[j];
        suffix_slots_q[j] <= suffix_result_item[j].slots;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events

  lane_event_t [EVENTS_PER_LANE-1:0] events_next;
  logic [PKT_LEN_W-1:0] end_offset[1:LANES];
  logic end_inside[1:LANES];
  logic old_live;
  logic new_live;

  assign old_live = (state_old_q != STATE_ROOT);
  assign new_live = (state_new_q != STATE_ROOT);

  // An occurrence ending in the carried bytes belongs to the previous packet
  for (genvar k = 1; k <= LANES; k++) begin : g_end
    logic [PKT_LEN_W-1:0] stream_end;
    assign stream_end = meta_compare.position + PKT_LEN_W'(LANE + k);
    assign end_inside[k] = meta_compare.valid && outs_compare_valid &&
        (stream_end > PKT_LEN_W'(meta_compare.carry_count));
    assign end_offset[k] = stream_end - PKT_LEN_W'(meta_compare.carry_count);
  end

  function automatic lane_event_t make_event(input logic valid, input logic [SIG_ID_W-1:0] sig,
                                             input rule_t rule, input logic [PKT_LEN_W-1:0] offset);
    lane_event_t lane_event;
    lane_event.valid = valid;
    lane_event.rule = rule;
    lane_event.evt.sig = sig;
    lane_event.evt.end_offset = offset;
    return lane_event;
  endfunction

  always_comb begin
    // Short strings
    for (int k = 1; k <= 3; k++) begin
      events_next[SLOT_SHORT1+k-1] = make_event(
        outs_compare[k-1].valid && end_inside[k],
        outs_compare[k-1].sig,
        outs_compare[k-1].rule,
        end_offset[k]
      );
    end

    // Suffixes, tested against the state before the step
    for (int j = 0; j < SUFFIXES; j++) begin
      for (int s = 0; s < SUFFIX_SLOTS; s++) begin
        suffix_slot_t slot;
        slot = suffix_slots_q[j][s];
        events_next[SLOT_SUFFIX+j*SUFFIX_SLOTS+s] = make_event(
          suffix_hit_q[j] && slot.valid && old_live && (slot.lo <= state_old_q) &&
                (state_old_q <= slot.hi) && end_inside[j+1],
          slot.sig,
          slot.rule,
          end_offset[j+1]
        );
      end
    end

    // 4-byte signatures
    events_next[SLOT_CHUNK] = make_event(
      outs_compare[3].valid && end_inside[4],
      outs_compare[3].sig,
      outs_compare[3].rule,
      end_offset[4]
    );

    // Whole-chunk signatures, tested against the new state
    for (int s = 0; s < PAIR_SLOTS; s++) begin
      pair_slot_t slot;
      slot = pair_slots_q[s];
      events_next[SLOT_PAIR+s] = make_event(
        pair_hit_q && slot.valid && slot.is_output && new_live && (slot.lo <= state_new_q) &&
              (state_new_q <= slot.hi) && end_inside[4],
        slot.payload[SIG_ID_W-1:0],
        slot.payload[SIG_ID_W+:RULE_W],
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
