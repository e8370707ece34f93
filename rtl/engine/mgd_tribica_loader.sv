// Write side of a TriBiCa detector. It takes the table manager's broadcast
// words of its own detector, repacks level entries to three bits, gathers the
// image words of one low node or one item, and writes each RAM word whole
// because the RAMs have no write mask. Item words are counted from word 0 of
// the item section, since an item may span a number of words that is not a
// power of two.
module mgd_tribica_loader
  import mgd_pkg::*;
#(
    parameter int unsigned ADDR_W = 14,
    parameter int unsigned ITEM_W = 108,
    parameter table_id_e TABLE_ID = TABLE_CHUNK,
    localparam int unsigned LEVELS = tribica_levels(ADDR_W),
    localparam int unsigned LOW_BITS = tribica_low_bits(ADDR_W),
    localparam int unsigned NODE_W = TRIBICA_LEVEL_BITS * LEVELS,
    localparam int unsigned IMAGE_ENTRY_W = 4,
    localparam int unsigned LEVEL_WORD_ENTRIES = TABLE_WORD_W / IMAGE_ENTRY_W,
    localparam int unsigned LEVEL_WORD_W = LEVEL_WORD_ENTRIES * TRIBICA_ENTRY_W,
    localparam int unsigned LEVEL_ADDR_W = ADDR_W + 1 - $clog2(LEVEL_WORD_ENTRIES),
    localparam int unsigned IMAGE_SLOT_W = 32,
    localparam int unsigned IMAGE_WORD_SLOTS = TABLE_WORD_W / IMAGE_SLOT_W,
    localparam int unsigned NODE_SLOTS = 1 << LOW_BITS,
    localparam int unsigned LOW_WORD_W = NODE_SLOTS * TRIBICA_SLOT_W,
    localparam int unsigned LOW_PARTS = NODE_SLOTS / IMAGE_WORD_SLOTS,
    localparam int unsigned LOW_PART_W = $clog2(LOW_PARTS),
    localparam int unsigned ITEM_WORDS = (ITEM_W + TABLE_WORD_W - 1) / TABLE_WORD_W,
    localparam int unsigned ITEM_PART_W = (ITEM_WORDS > 1) ? $clog2(ITEM_WORDS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  table_write_t                    table_write,
    output logic         [      LEVELS-1:0] level_write_en,
    output logic                            level_write_epoch,
    output logic         [LEVEL_ADDR_W-1:0] level_write_addr,
    output logic         [LEVEL_WORD_W-1:0] level_write_data,
    output logic                            low_write_en,
    output logic                            low_write_epoch,
    output logic         [      NODE_W-1:0] low_write_addr,
    output logic         [  LOW_WORD_W-1:0] low_write_data,
    output logic                            item_write_en,
    output logic                            item_write_epoch,
    output logic         [      ADDR_W-1:0] item_write_addr,
    output logic         [      ITEM_W-1:0] item_write_data
);

  if (LOW_PARTS < 2) begin : g_low_check
    $error("mgd_tribica_loader expects at least two image words per low node");
  end

  // Input register
  logic write_valid_s1;
  logic write_epoch_s1;
  logic [3:0] write_section_s1;
  logic [TABLE_WORD_ADDR_W-1:0] write_word_s1;
  logic [TABLE_WORD_W-1:0] write_data_s1;
  logic write_take;

  assign write_take = table_write.valid && (table_write.table_id == TABLE_ID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
    end else begin
      write_valid_s1 <= write_take;
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      write_epoch_s1   <= table_write.epoch;
      write_section_s1 <= table_write.section;
      write_word_s1    <= table_write.word;
      write_data_s1    <= table_write.data;
    end
  end

  // Section decode
  logic [LEVELS-1:0] level_hit_s1;
  logic low_hit_s1;
  logic item_hit_s1;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level_hit
    assign level_hit_s1[l] = write_valid_s1 && (write_section_s1 == 4'(l));
  end

  assign low_hit_s1  = write_valid_s1 && (write_section_s1 == TABLE_SECTION_LOW);
  assign item_hit_s1 = write_valid_s1 && (write_section_s1 == TABLE_SECTION_ITEMS);

  // Level entries, four image bits to three
  logic [LEVEL_WORD_W-1:0] level_data_s1;

  for (genvar i = 0; i < LEVEL_WORD_ENTRIES; i++) begin : g_level_entry
    assign level_data_s1[i*TRIBICA_ENTRY_W+:TRIBICA_ENTRY_W] =
        write_data_s1[i*IMAGE_ENTRY_W+:TRIBICA_ENTRY_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_write_en <= '0;
    end else begin
      level_write_en <= level_hit_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (|level_hit_s1) begin
      level_write_epoch <= write_epoch_s1;
      level_write_addr  <= write_word_s1[LEVEL_ADDR_W-1:0];
      level_write_data  <= level_data_s1;
    end
  end

  // Low node gather
  localparam int unsigned PART_SLOTS_W = IMAGE_WORD_SLOTS * TRIBICA_SLOT_W;

  logic [PART_SLOTS_W-1:0] low_slots_s1;
  logic [PART_SLOTS_W-1:0] low_buffer_q[LOW_PARTS-1];
  logic [LOW_PART_W-1:0] low_part_s1;
  logic low_last_s1;

  for (genvar k = 0; k < IMAGE_WORD_SLOTS; k++) begin : g_low_slot
    assign low_slots_s1[k*TRIBICA_SLOT_W+:TRIBICA_SLOT_W] =
        write_data_s1[k*IMAGE_SLOT_W+:TRIBICA_SLOT_W];
  end

  assign low_part_s1 = write_word_s1[LOW_PART_W-1:0];
  assign low_last_s1 = (low_part_s1 == LOW_PART_W'(LOW_PARTS - 1));

  for (genvar p = 0; p < LOW_PARTS - 1; p++) begin : g_low_buffer
    always_ff @(posedge clk) begin
      if (low_hit_s1 && (low_part_s1 == LOW_PART_W'(p))) begin
        low_buffer_q[p] <= low_slots_s1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_write_en <= 1'b0;
    end else begin
      low_write_en <= low_hit_s1 && low_last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (low_hit_s1 && low_last_s1) begin
      low_write_epoch <= write_epoch_s1;
      low_write_addr <= write_word_s1[LOW_PART_W+:NODE_W];
      low_write_data[(LOW_PARTS-1)*PART_SLOTS_W+:PART_SLOTS_W] <= low_slots_s1;
      for (int p = 0; p < LOW_PARTS - 1; p++) begin
        low_write_data[p*PART_SLOTS_W+:PART_SLOTS_W] <= low_buffer_q[p];
      end
    end
  end

  // Item gather
  logic [ITEM_PART_W-1:0] item_part_q;
  logic [ADDR_W-1:0] item_index_q;
  logic [ITEM_PART_W-1:0] item_part_s1;
  logic [ADDR_W-1:0] item_index_s1;
  logic item_last_s1;
  /* verilator lint_off UNUSEDSIGNAL */  // padding above the item in its last word
  logic [ITEM_WORDS*TABLE_WORD_W-1:0] item_whole_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign item_part_s1  = (write_word_s1 == '0) ? '0 : item_part_q;
  assign item_index_s1 = (write_word_s1 == '0) ? '0 : item_index_q;
  assign item_last_s1  = (item_part_s1 == ITEM_PART_W'(ITEM_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_part_q  <= '0;
      item_index_q <= '0;
    end else if (item_hit_s1) begin
      item_part_q  <= item_last_s1 ? '0 : item_part_s1 + 1'b1;
      item_index_q <= item_last_s1 ? item_index_s1 + 1'b1 : item_index_s1;
    end
  end

  if (ITEM_WORDS > 1) begin : g_item_buffer
    logic [TABLE_WORD_W-1:0] item_buffer_q[ITEM_WORDS-1];

    for (genvar p = 0; p < ITEM_WORDS - 1; p++) begin : g_part
      always_ff @(posedge clk) begin
        if (item_hit_s1 && (item_part_s1 == ITEM_PART_W'(p))) begin
          item_buffer_q[p] <= write_data_s1;
        end
      end
      assign item_whole_s1[p*TABLE_WORD_W+:TABLE_WORD_W] = item_buffer_q[p];
    end
  end

  assign item_whole_s1[(ITEM_WORDS-1)*TABLE_WORD_W+:TABLE_WORD_W] = write_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_write_en <= 1'b0;
    end else begin
      item_write_en <= item_hit_s1 && item_last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (item_hit_s1 && item_last_s1) begin
      item_write_epoch <= write_epoch_s1;
      item_write_addr  <= item_index_s1;
      item_write_data  <= item_whole_s1[ITEM_W-1:0];
    end
  end

endmodule
