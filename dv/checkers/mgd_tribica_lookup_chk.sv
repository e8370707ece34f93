// Bound checker of mgd_tribica_lookup
module mgd_tribica_lookup_chk
  import mgd_pkg::*;
#(
    parameter int unsigned ADDR_W   = 14,
    parameter int unsigned ITEM_W   = 108,
    parameter table_id_e   TABLE_ID = TABLE_CHUNK,
    parameter int unsigned LATENCY  = 13
) (
    input logic         clk,
    input logic         rst_n,
    input logic         lookup_valid,
    input logic         lookup_epoch,
    input logic         result_valid,
    input logic         result_hit,
    input table_write_t table_write
);

  localparam int unsigned LEVELS = tribica_levels(ADDR_W);
  localparam int unsigned LEVEL_WORDS = (1 << (ADDR_W + 1)) / (TABLE_WORD_W / 4);
  localparam int unsigned LOW_WORDS = (1 << ADDR_W) / (TABLE_WORD_W / 32);
  localparam int unsigned ITEM_WORDS = (ITEM_W + TABLE_WORD_W - 1) / TABLE_WORD_W;
  localparam int unsigned ITEM_SECTION_WORDS = (1 << ADDR_W) * ITEM_WORDS;

  logic own_write;
  logic item_write;
  logic [TABLE_WORD_ADDR_W-1:0] item_word_q;
  logic item_word_seen_q;
  logic [LATENCY-1:0] history_q;

  // Input history, cleared with the unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[LATENCY-2:0], lookup_valid};
    end
  end

  assign own_write  = table_write.valid && (table_write.table_id == TABLE_ID);
  assign item_write = own_write && (table_write.section == TABLE_SECTION_ITEMS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_word_seen_q <= 1'b0;
    end else if (item_write) begin
      item_word_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (item_write) begin
      item_word_q <= table_write.word;
    end
  end

  // Controls known
  a_lookup_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(lookup_valid));
  a_lookup_epoch_known :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> !$isunknown(lookup_epoch));
  a_write_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(table_write.valid));
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({result_valid, result_hit}));

  // Fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == history_q[LATENCY-1]);
  a_hit_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) result_hit |-> result_valid);

  // A load never writes the epoch being looked up
  a_write_epoch_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_write.valid && lookup_valid |-> table_write.epoch != lookup_epoch);

  // Own words name a section and stay inside it
  a_section_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_write |-> 32'(table_write.section) < LEVELS
          || table_write.section == TABLE_SECTION_LOW
          || table_write.section == TABLE_SECTION_ITEMS);
  a_level_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_write && 32'(table_write.section) < LEVELS |-> 32'(table_write.word) < LEVEL_WORDS);
  a_low_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_write && table_write.section == TABLE_SECTION_LOW
      |-> 32'(table_write.word) < LOW_WORDS);
  a_item_word_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_write |-> 32'(table_write.word) < ITEM_SECTION_WORDS);

  // Item words arrive in order from word 0
  a_item_word_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_write && table_write.word != '0
      |-> item_word_seen_q && table_write.word == item_word_q + 1'b1);

endmodule

bind mgd_tribica_lookup mgd_tribica_lookup_chk #(
    .ADDR_W  (ADDR_W),
    .ITEM_W  (ITEM_W),
    .TABLE_ID(TABLE_ID),
    .LATENCY (LATENCY)
) u_tribica_lookup_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(lookup_valid),
    .lookup_epoch(lookup_epoch),
    .result_valid(result_valid),
    .result_hit  (result_hit),
    .table_write (table_write)
);
