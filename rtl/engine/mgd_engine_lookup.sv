// TriBiCa lookup behind a delay line, so that a detector's result arrives at
// the stage its users expect, ISSUE_DELAY plus the lookup latency after issue.
module mgd_engine_lookup
  import mgd_pkg::*;
#(
    parameter int unsigned ADDR_W      = 14,
    parameter int unsigned KEY_BITS    = 32,
    parameter int unsigned ITEM_W      = 108,
    parameter table_id_e   TABLE_ID    = TABLE_CHUNK,
    parameter int unsigned ISSUE_DELAY = 0,
    parameter bit          HOLD_RESULT = 1'b1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        issue_valid,
    input  logic                        issue_epoch,
    input  logic         [KEY_BITS-1:0] issue_key,
    output logic                        result_valid,
    output logic                        result_hit,
    output logic         [  ADDR_W-1:0] result_addr,
    output logic         [  ITEM_W-1:0] result_item,
    input  table_write_t                table_write,
    input  logic         [  SEED_W-1:0] seeds       [EPOCHS][MAX_LEVELS]
);

  logic lookup_valid;
  logic [KEY_BITS:0] lookup_data;

  mgd_engine_delay #(
      .DEPTH(ISSUE_DELAY),
      .WIDTH(KEY_BITS + 1)
  ) u_issue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_valid),
      .in_data  ({issue_epoch, issue_key}),
      .out_valid(lookup_valid),
      .out_data (lookup_data)
  );

  mgd_tribica_lookup #(
      .ADDR_W  (ADDR_W),
      .KEY_BITS(KEY_BITS),
      .ITEM_W     (ITEM_W),
      .TABLE_ID   (TABLE_ID),
      .HOLD_RESULT(HOLD_RESULT)
  ) u_lookup (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_epoch(lookup_data[KEY_BITS]),
      .lookup_key  (lookup_data[KEY_BITS-1:0]),
      .result_valid(result_valid),
      .result_hit  (result_hit),
      .result_addr (result_addr),
      .result_item (result_item),
      .table_write (table_write),
      .seeds       (seeds)
  );

endmodule
