// TriBiCa minimal perfect hash lookup, one key per cycle at a fixed latency.
// The key is hashed with every level seed and the tag seed in three pipeline
// stages, walks the aggregated levels with one RAM read per level, reads its
// low node, picks the slot whose tag matches and compares the whole key with
// the stored item. Both epochs are held in separate RAMs, and a lookup reads
// the epoch it is given. The result address and item hold until the next
// result, or with HOLD_RESULT clear load in every cycle and mean something
// only with a hit.
module mgd_tribica_lookup
  import mgd_pkg::*;
#(
    parameter int unsigned ADDR_W      = 14,
    parameter int unsigned KEY_BITS    = 32,
    parameter int unsigned ITEM_W      = 108,
    parameter table_id_e   TABLE_ID    = TABLE_CHUNK,
    parameter bit          HOLD_RESULT = 1'b1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        lookup_valid,
    input  logic                        lookup_epoch,
    input  logic         [KEY_BITS-1:0] lookup_key,
    output logic                        result_valid,
    output logic                        result_hit,
    output logic         [  ADDR_W-1:0] result_addr,
    output logic         [  ITEM_W-1:0] result_item,
    input  table_write_t                table_write,
    input  logic         [  SEED_W-1:0] seeds       [EPOCHS][MAX_LEVELS]
);

  localparam int unsigned LEVELS = tribica_levels(ADDR_W);
  /* verilator lint_off UNUSEDPARAM */  // read by the bound checker
  localparam int unsigned LATENCY = tribica_levels(ADDR_W) + 8;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned LOW_BITS = tribica_low_bits(ADDR_W);
  localparam int unsigned NODE_W = TRIBICA_LEVEL_BITS * LEVELS;
  localparam int unsigned HASHES = LEVELS + 1;
  localparam int unsigned LEVEL_WORD_ENTRIES = TABLE_WORD_W / 4;
  localparam int unsigned LEVEL_SELECT_W = $clog2(LEVEL_WORD_ENTRIES);
  localparam int unsigned LEVEL_WORD_W = LEVEL_WORD_ENTRIES * TRIBICA_ENTRY_W;
  localparam int unsigned LEVEL_ADDR_W = ADDR_W + 1 - LEVEL_SELECT_W;
  localparam int unsigned NODE_SLOTS = 1 << LOW_BITS;
  localparam int unsigned LOW_WORD_W = NODE_SLOTS * TRIBICA_SLOT_W;

  if (LEVELS < 1 || LEVELS >= MAX_LEVELS || KEY_BITS > KEY_W || KEY_BITS > ITEM_W)
  begin : g_param_check
    $error("mgd_tribica_lookup parameters out of range");
  end

  typedef struct packed {
    logic [TRIBICA_LEVEL_BITS-1:0] next;
    logic data;
  } level_entry_t;

  typedef struct packed {
    logic valid;
    logic [TRIBICA_TAG_W-1:0] tag;
  } low_slot_t;

  // Input register
  // The seeds of the lookup's epoch are picked here rather than after the
  // register, because the epoch register would select every seed bit of
  // every hash, a load that made the first hash round the latest path.
  logic lookup_valid_s1;
  logic lookup_epoch_s1;
  logic [KEY_BITS-1:0] lookup_key_s1;
  logic [SEED_W-1:0] lookup_seeds_s1[HASHES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
    end else begin
      lookup_valid_s1 <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      lookup_epoch_s1 <= lookup_epoch;
      lookup_key_s1   <= lookup_key;
      for (int h = 0; h < HASHES; h++) begin
        lookup_seeds_s1[h] <= seeds[lookup_epoch][h];
      end
    end
  end

  // Hash rounds
  logic hash_valid_s2;
  logic hash_valid_s3;
  logic hash_epoch_s2;
  logic hash_epoch_s3;
  logic [KEY_BITS-1:0] hash_key_s2;
  logic [KEY_BITS-1:0] hash_key_s3;
  logic [31:0] hash_s2[HASHES];
  logic [31:0] hash_s3[HASHES];

  // Level walk, stage j is 4 + j cycles after the lookup
  logic walk_valid_q[LEVELS+1];
  logic walk_epoch_q[LEVELS+1];
  logic walk_alive_q[LEVELS+1];
  logic [KEY_BITS-1:0] walk_key_q[LEVELS+1];
  logic [NODE_W-1:0] walk_node_q[LEVELS+1];
  logic [31:0] walk_hash_q[LEVELS+1][HASHES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_valid_s2   <= 1'b0;
      hash_valid_s3   <= 1'b0;
      walk_valid_q[0] <= 1'b0;
    end else begin
      hash_valid_s2   <= lookup_valid_s1;
      hash_valid_s3   <= hash_valid_s2;
      walk_valid_q[0] <= hash_valid_s3;
    end
  end

  for (genvar h = 0; h < HASHES; h++) begin : g_hash
    logic [31:0] round1_mix;
    logic [31:0] round1_sum;
    logic [31:0] round2_sum;
    logic [31:0] round3_sum;

    assign round1_mix = 32'(lookup_key_s1) ^ lookup_seeds_s1[h];
    assign round1_sum = round1_mix + (round1_mix << 10);
    assign round2_sum = hash_s2[h] + (hash_s2[h] << 3);
    assign round3_sum = hash_s3[h] + (hash_s3[h] << 15);

    always_ff @(posedge clk) begin
      if (lookup_valid_s1) begin
        hash_s2[h] <= round1_sum ^ (round1_sum >> 6);
      end
      if (hash_valid_s2) begin
        hash_s3[h] <= round2_sum ^ (round2_sum >> 11);
      end
      if (hash_valid_s3) begin
        walk_hash_q[0][h] <= round3_sum ^ (round3_sum >> 13);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      hash_epoch_s2 <= lookup_epoch_s1;
      hash_key_s2   <= lookup_key_s1;
    end
    if (hash_valid_s2) begin
      hash_epoch_s3 <= hash_epoch_s2;
      hash_key_s3   <= hash_key_s2;
    end
    if (hash_valid_s3) begin
      walk_epoch_q[0] <= hash_epoch_s3;
      walk_key_q[0]   <= hash_key_s3;
    end
  end

  // Level reads
  logic [NODE_W-1:0] walk_node_next[LEVELS+1];
  logic walk_alive_next[LEVELS+1];
  logic [LEVEL_WORD_W-1:0] level_read_data[LEVELS];

  logic [LEVELS-1:0] level_write_en;
  logic level_write_epoch;
  logic [LEVEL_ADDR_W-1:0] level_write_addr;
  logic [LEVEL_WORD_W-1:0] level_write_data;
  logic low_write_en;
  logic low_write_epoch;
  logic [NODE_W-1:0] low_write_addr;
  logic [LOW_WORD_W-1:0] low_write_data;
  logic item_write_en;
  logic item_write_epoch;
  logic [ADDR_W-1:0] item_write_addr;
  logic [ITEM_W-1:0] item_write_data;

  assign walk_node_next[0]  = '0;
  assign walk_alive_next[0] = 1'b1;

  for (genvar j = 1; j <= LEVELS; j++) begin : g_walk_resolve
    localparam int unsigned PREV_BIN_W = tribica_bin_w(ADDR_W, j - 1);

    level_entry_t entry;
    logic [LEVEL_SELECT_W-1:0] entry_select;

    assign entry_select = walk_hash_q[j][j-1][32-PREV_BIN_W+:LEVEL_SELECT_W];
    assign entry = level_read_data[j-1][entry_select*TRIBICA_ENTRY_W+:TRIBICA_ENTRY_W];
    assign walk_node_next[j] = (walk_node_q[j] << TRIBICA_LEVEL_BITS) | NODE_W'(entry.next);
    assign walk_alive_next[j] = walk_alive_q[j] && entry.data;
  end

  for (genvar j = 0; j < LEVELS; j++) begin : g_level
    localparam int unsigned BIN_W = tribica_bin_w(ADDR_W, j);

    logic [LEVEL_ADDR_W-1:0] level_addr;

    if (j == 0) begin : g_root
      assign level_addr = walk_hash_q[j][j][31-:LEVEL_ADDR_W];
    end else begin : g_inner
      assign level_addr = {
        walk_node_next[j][TRIBICA_LEVEL_BITS*j-1:0], walk_hash_q[j][j][31-:BIN_W-LEVEL_SELECT_W]
      };
    end

    mgd_tribica_epoch_ram #(
        .DEPTH(1 << LEVEL_ADDR_W),
        .WIDTH(LEVEL_WORD_W)
    ) u_level_ram (
        .clk        (clk),
        .rst_n      (rst_n),
        .read_en    (walk_valid_q[j]),
        .read_epoch (walk_epoch_q[j]),
        .read_addr  (level_addr),
        .read_data  (level_read_data[j]),
        .write_en   (level_write_en[j]),
        .write_epoch(level_write_epoch),
        .write_addr (level_write_addr),
        .write_data (level_write_data)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walk_valid_q[j+1] <= 1'b0;
        walk_alive_q[j+1] <= 1'b0;
      end else begin
        walk_valid_q[j+1] <= walk_valid_q[j];
        if (walk_valid_q[j]) begin
          walk_alive_q[j+1] <= walk_alive_next[j];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (walk_valid_q[j]) begin
        walk_epoch_q[j+1] <= walk_epoch_q[j];
        walk_key_q[j+1]   <= walk_key_q[j];
        walk_node_q[j+1]  <= walk_node_next[j];
        walk_hash_q[j+1]  <= walk_hash_q[j];
      end
    end
  end

  // Low node read
  logic [LOW_WORD_W-1:0] low_read_data;

  mgd_tribica_epoch_ram #(
      .DEPTH(1 << NODE_W),
      .WIDTH(LOW_WORD_W)
  ) u_low_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_en    (walk_valid_q[LEVELS]),
      .read_epoch (walk_epoch_q[LEVELS]),
      .read_addr  (walk_node_next[LEVELS]),
      .read_data  (low_read_data),
      .write_en   (low_write_en),
      .write_epoch(low_write_epoch),
      .write_addr (low_write_addr),
      .write_data (low_write_data)
  );

  logic tag_valid_q;
  logic tag_epoch_q;
  logic tag_alive_q;
  logic [KEY_BITS-1:0] tag_key_q;
  logic [NODE_W-1:0] tag_node_q;
  logic [TRIBICA_TAG_W-1:0] tag_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= 1'b0;
      tag_alive_q <= 1'b0;
    end else begin
      tag_valid_q <= walk_valid_q[LEVELS];
      if (walk_valid_q[LEVELS]) begin
        tag_alive_q <= walk_alive_next[LEVELS];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_valid_q[LEVELS]) begin
      tag_epoch_q <= walk_epoch_q[LEVELS];
      tag_key_q   <= walk_key_q[LEVELS];
      tag_node_q  <= walk_node_next[LEVELS];
      tag_value_q <= walk_hash_q[LEVELS][LEVELS][31-:TRIBICA_TAG_W];
    end
  end

  // Tag select, lowest matching slot
  logic [NODE_SLOTS-1:0] tag_match;
  logic [  LOW_BITS-1:0] tag_slot;

  for (genvar s = 0; s < NODE_SLOTS; s++) begin : g_tag
    low_slot_t slot;

    assign slot = low_read_data[s*TRIBICA_SLOT_W+:TRIBICA_SLOT_W];
    assign tag_match[s] = slot.valid && (slot.tag == tag_value_q);
  end

  always_comb begin
    tag_slot = '0;
    for (int s = NODE_SLOTS - 1; s >= 0; s--) begin
      if (tag_match[s]) begin
        tag_slot = LOW_BITS'(s);
      end
    end
  end

  logic item_valid_q;
  logic item_epoch_q;
  logic item_candidate_q;
  logic [KEY_BITS-1:0] item_key_q;
  logic [ADDR_W-1:0] item_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
      item_candidate_q <= 1'b0;
    end else begin
      item_valid_q <= tag_valid_q;
      if (tag_valid_q) begin
        item_candidate_q <= tag_alive_q && (|tag_match);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid_q) begin
      item_epoch_q <= tag_epoch_q;
      item_key_q   <= tag_key_q;
      item_addr_q  <= {tag_node_q, tag_slot};
    end
  end

  // Item read
  logic [ITEM_W-1:0] item_read_data;

  mgd_tribica_epoch_ram #(
      .DEPTH(1 << ADDR_W),
      .WIDTH(ITEM_W)
  ) u_item_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_en    (item_valid_q),
      .read_epoch (item_epoch_q),
      .read_addr  (item_addr_q),
      .read_data  (item_read_data),
      .write_en   (item_write_en),
      .write_epoch(item_write_epoch),
      .write_addr (item_write_addr),
      .write_data (item_write_data)
  );

  logic compare_valid_q;
  logic compare_candidate_q;
  logic [KEY_BITS-1:0] compare_key_q;
  logic [ADDR_W-1:0] compare_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
      compare_candidate_q <= 1'b0;
    end else begin
      compare_valid_q <= item_valid_q;
      if (item_valid_q) begin
        compare_candidate_q <= item_candidate_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_q) begin
      compare_key_q  <= item_key_q;
      compare_addr_q <= item_addr_q;
    end
  end

  // Key compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_hit   <= 1'b0;
    end else begin
      result_valid <= compare_valid_q;
      result_hit   <= compare_valid_q && compare_candidate_q &&
          (item_read_data[KEY_BITS-1:0] == compare_key_q);
    end
  end

  // Without the hold the result registers take no enable. Synthesis counts
  // an enabled register as one behind a clock gate, whose later clock left
  // too little of the output budget where the result drives a unit output.
  if (HOLD_RESULT) begin : g_hold
    always_ff @(posedge clk) begin
      if (compare_valid_q) begin
        result_addr <= compare_addr_q;
        result_item <= item_read_data;
      end
    end
  end else begin : g_load
    always_ff @(posedge clk) begin
      result_addr <= compare_addr_q;
      result_item <= item_read_data;
    end
  end

  // Table writes
  mgd_tribica_loader #(
      .ADDR_W  (ADDR_W),
      .ITEM_W  (ITEM_W),
      .TABLE_ID(TABLE_ID)
  ) u_loader (
      .clk              (clk),
      .rst_n            (rst_n),
      .table_write      (table_write),
      .level_write_en   (level_write_en),
      .level_write_epoch(level_write_epoch),
      .level_write_addr (level_write_addr),
      .level_write_data (level_write_data),
      .low_write_en     (low_write_en),
      .low_write_epoch  (low_write_epoch),
      .low_write_addr   (low_write_addr),
      .low_write_data   (low_write_data),
      .item_write_en    (item_write_en),
      .item_write_epoch (item_write_epoch),
      .item_write_addr  (item_write_addr),
      .item_write_data  (item_write_data)
  );

endmodule
