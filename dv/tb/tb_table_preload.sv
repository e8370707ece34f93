// Table image preload into the epoch RAMs of every slice, for tests that are not about the load

// Image words and where each table section starts in them
package tb_table_preload_pkg;
  import mgd_pkg::*;
  import mgd_table_image_pkg::*;

  logic [TABLE_WORD_W-1:0] image[];
  logic target_epoch;
  event fill;
  int unsigned rams_filled;
  int unsigned managers_set;

  // First image word and word count of each table section
  int unsigned section_start[16][16];
  int unsigned section_words[16][16];

  function automatic void map_sections();
    int unsigned start = 0;
    foreach (section_words[t, s]) section_words[t][s] = 0;
    for (int unsigned s = 0; s < SEGMENTS; s++) begin
      segment_t segment = image_segment(s);
      if (segment.kind == SEGMENT_TABLE) begin
        section_start[segment.table_id][segment.section] = start;
        section_words[segment.table_id][segment.section] = 32'(segment.words);
      end
      start += 32'(segment.words);
    end
  endfunction

  function automatic logic [TABLE_WORD_W-1:0] table_word(table_id_e table_id, logic [3:0] section,
                                                         int unsigned word);
    if (word >= section_words[table_id][section])
      $fatal(1, "word %0d past section %0d of table %0d", word, section, table_id);
    return image[section_start[table_id][section]+word];
  endfunction

  // Fills the given epoch of every table and of the table manager in the current time step
  task automatic preload(logic epoch);
    map_sections();
    target_epoch = epoch;
    rams_filled  = 0;
    managers_set = 0;
    ->fill;
    #0;
    if (managers_set != 1 || rams_filled == 0)
      $fatal(1, "the preload reached %0d table managers and %0d RAMs", managers_set, rams_filled);
    $display("table image preloaded into epoch %0d, %0d RAMs", epoch, rams_filled);
  endtask

  // Entries that the loader writes into a RAM of the given depth, each taking parts words
  function automatic int unsigned entries(table_id_e table_id, logic [3:0] section,
                                          int unsigned parts, int unsigned depth);
    int unsigned count = section_words[table_id][section] / parts;
    return (count < depth) ? count : depth;
  endfunction
endpackage

// Seeds and port ranges of the epoch, and the state of the last settle cycle of a good load
module tb_manager_preload
  import mgd_pkg::*;
  import mgd_table_image_pkg::*;
();
  import tb_table_preload_pkg::*;

  localparam int unsigned SEEDS_PER_WORD = TABLE_WORD_W / SEED_W;

  /* verilator lint_off MULTIDRIVEN */
  always @(fill) begin
    for (int d = 0; d < HASHED_DETECTORS; d++)
    for (int slot = 0; slot < MAX_LEVELS; slot++)
    mgd_table_manager.seeds[target_epoch][d][slot] =
        image[HEADER_WORDS+2*d+slot/SEEDS_PER_WORD][SEED_W*(slot%SEEDS_PER_WORD)+:SEED_W];
    for (int r = 0; r < PORT_RANGES; r++)
    mgd_table_manager.port_ranges[target_epoch][r] =
        port_range_t'(image[HEADER_WORDS+SEED_WORDS+r]);
    mgd_table_manager.target_epoch = target_epoch;
    mgd_table_manager.load_len_q = HOST_ADDR_W'(IMAGE_BYTES);
    mgd_table_manager.settle_count_q = '0;
    mgd_table_manager.load_state = mgd_table_manager.LOAD_SETTLE;
    managers_set++;
  end
  /* verilator lint_on MULTIDRIVEN */
endmodule

// Levels, low nodes and items of one TriBiCa detector, packed as its loader packs them
module tb_tribica_preload
  import mgd_pkg::*;
#(
    parameter int unsigned ADDR_W   = 14,
    parameter int unsigned ITEM_W   = 108,
    parameter table_id_e   TABLE_ID = TABLE_CHUNK
) ();
  import tb_table_preload_pkg::*;

  localparam int unsigned LEVELS = tribica_levels(ADDR_W);
  localparam int unsigned LOW_BITS = tribica_low_bits(ADDR_W);
  localparam int unsigned NODE_W = TRIBICA_LEVEL_BITS * LEVELS;
  localparam int unsigned LEVEL_WORD_ENTRIES = TABLE_WORD_W / 4;
  localparam int unsigned LEVEL_WORD_W = LEVEL_WORD_ENTRIES * TRIBICA_ENTRY_W;
  localparam int unsigned LEVEL_WORDS = 1 << (ADDR_W + 1 - $clog2(LEVEL_WORD_ENTRIES));
  localparam int unsigned IMAGE_WORD_SLOTS = TABLE_WORD_W / 32;
  localparam int unsigned NODE_SLOTS = 1 << LOW_BITS;
  localparam int unsigned LOW_PARTS = NODE_SLOTS / IMAGE_WORD_SLOTS;
  localparam int unsigned PART_W = IMAGE_WORD_SLOTS * TRIBICA_SLOT_W;
  localparam int unsigned ITEM_WORDS = (ITEM_W + TABLE_WORD_W - 1) / TABLE_WORD_W;

  function automatic logic [LEVEL_WORD_W-1:0] level_word(int unsigned level, int unsigned address);
    logic [TABLE_WORD_W-1:0] word = table_word(TABLE_ID, 4'(level), address);
    logic [LEVEL_WORD_W-1:0] packed_word;
    for (int i = 0; i < LEVEL_WORD_ENTRIES; i++)
    packed_word[i*TRIBICA_ENTRY_W+:TRIBICA_ENTRY_W] = word[i*4+:TRIBICA_ENTRY_W];
    return packed_word;
  endfunction

  function automatic logic [NODE_SLOTS*TRIBICA_SLOT_W-1:0] low_word(int unsigned node);
    logic [NODE_SLOTS*TRIBICA_SLOT_W-1:0] packed_word;
    for (int p = 0; p < LOW_PARTS; p++) begin
      logic [TABLE_WORD_W-1:0] word = table_word(TABLE_ID, TABLE_SECTION_LOW, node * LOW_PARTS + p);
      for (int k = 0; k < IMAGE_WORD_SLOTS; k++)
      packed_word[p*PART_W+k*TRIBICA_SLOT_W+:TRIBICA_SLOT_W] = word[k*32+:TRIBICA_SLOT_W];
    end
    return packed_word;
  endfunction

  function automatic logic [ITEM_W-1:0] item_word(int unsigned item);
    logic [ITEM_WORDS*TABLE_WORD_W-1:0] whole;
    for (int p = 0; p < ITEM_WORDS; p++)
    whole[p*TABLE_WORD_W+:TABLE_WORD_W] =
        table_word(TABLE_ID, TABLE_SECTION_ITEMS, item * ITEM_WORDS + p);
    return whole[ITEM_W-1:0];
  endfunction

  /* verilator lint_off MULTIDRIVEN */
  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch_fill
    for (genvar j = 0; j < LEVELS; j++) begin : g_level_fill
      always @(fill) begin
        if (target_epoch == 1'(e)) begin
          for (int a = 0; a < entries(TABLE_ID, 4'(j), 1, LEVEL_WORDS); a++)
          g_level[j].u_level_ram.g_bank[e].u_ram.mem[a] = level_word(j, a);
          rams_filled++;
        end
      end
    end

    always @(fill) begin
      if (target_epoch == 1'(e)) begin
        for (int n = 0; n < entries(TABLE_ID, TABLE_SECTION_LOW, LOW_PARTS, 1 << NODE_W); n++)
        u_low_ram.g_bank[e].u_ram.mem[n] = low_word(n);
        for (int i = 0; i < entries(TABLE_ID, TABLE_SECTION_ITEMS, ITEM_WORDS, 1 << ADDR_W); i++)
        u_item_ram.g_bank[e].u_ram.mem[i] = item_word(i);
        rams_filled += 2;
      end
    end
  end
  /* verilator lint_on MULTIDRIVEN */
endmodule

// Entry w of a list table sits in bank w mod WAYS
module tb_list_preload
  import mgd_pkg::*;
#(
    parameter int unsigned ENTRIES = 4096,
    parameter int unsigned WAYS = 8,
    parameter int unsigned WIDTH = 74,
    parameter table_id_e TABLE_ID = TABLE_STATE_LIST
) ();
  import tb_table_preload_pkg::*;

  /* verilator lint_off MULTIDRIVEN */
  for (genvar e = 0; e < EPOCHS; e++) begin : g_epoch_fill
    for (genvar b = 0; b < WAYS; b++) begin : g_way_fill
      always @(fill) begin
        if (target_epoch == 1'(e)) begin
          for (int w = b; w < entries(TABLE_ID, TABLE_SECTION_ITEMS, 1, ENTRIES); w += WAYS)
          g_bank[b].u_bank.g_bank[e].u_ram.mem[w/WAYS] =
              WIDTH'(table_word(TABLE_ID, TABLE_SECTION_ITEMS, w));
          rams_filled++;
        end
      end
    end
  end
  /* verilator lint_on MULTIDRIVEN */
endmodule

// Continuation rows of the chain step, one state a word
module tb_continuation_preload
  import mgd_pkg::*;
#(
    parameter int unsigned STATES = 256,
    parameter int unsigned ROW_W  = 64,
    parameter int unsigned EPOCHS = 2
) ();
  import tb_table_preload_pkg::*;

  /* verilator lint_off MULTIDRIVEN */
  for (genvar e = 0; e < EPOCHS; e++) begin : g_fill
    always @(fill) begin
      if (target_epoch == 1'(e)) begin
        for (int s = 0; s < entries(TABLE_CONTINUATION, TABLE_SECTION_ITEMS, 1, STATES); s++)
        mgd_chain_step.g_epoch[e].u_continuation.mem[s] =
            ROW_W'(table_word(TABLE_CONTINUATION, TABLE_SECTION_ITEMS, s));
        rams_filled++;
      end
    end
  end
  /* verilator lint_on MULTIDRIVEN */
endmodule

// One-byte signatures, both epochs in one RAM with the epoch as the top address bit
module tb_short1_preload
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
();
  import tb_table_preload_pkg::*;

  /* verilator lint_off MULTIDRIVEN */
  always @(fill) begin
    for (int w = 0; w < entries(TABLE_SHORT1, TABLE_SECTION_ITEMS, 1, 1 << SHORT1_ADDR_W); w++)
    u_short1.mem[{target_epoch, SHORT1_ADDR_W'(w)}] =
        SHORT1_ITEM_W'(table_word(TABLE_SHORT1, TABLE_SECTION_ITEMS, w));
    rams_filled++;
  end
  /* verilator lint_on MULTIDRIVEN */
endmodule

bind mgd_table_manager tb_manager_preload u_tb_preload ();

bind mgd_tribica_lookup tb_tribica_preload #(
    .ADDR_W  (ADDR_W),
    .ITEM_W  (ITEM_W),
    .TABLE_ID(TABLE_ID)
) u_tb_preload ();

bind mgd_list_memory tb_list_preload #(
    .ENTRIES (ENTRIES),
    .WAYS    (WAYS),
    .WIDTH   (WIDTH),
    .TABLE_ID(TABLE_ID)
) u_tb_preload ();

bind mgd_chain_step tb_continuation_preload #(
    .STATES(STATES),
    .ROW_W (ROW_W),
    .EPOCHS(EPOCHS)
) u_tb_preload ();

bind mgd_scan_lane tb_short1_preload u_tb_preload ();
