// One lane of the scan engine: chunk, short 1, short 2 and short 3 detectors
// at stream position 4t + LANE. Each lookup is issued late enough that all
// four results meet at the detect stage, DETECT_STAGES cycles after the
// window stage. Short 1 is a direct table of 256 outputs per epoch. The
// chunk lookup, the slowest, drives detect from its own result registers,
// so the chunk id and state mean something only with the chunk hit. The
// others are issued a cycle earlier, and their gated results leave from
// detect registers of the lane.
module mgd_scan_lane
  import mgd_pkg::*;
  import mgd_engine_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the lane fields of the window meta
    input  scan_meta_t                 window_meta,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [LANES*8-1:0] lane_bytes,
    input  table_write_t               table_write,
    input  logic         [ SEED_W-1:0] chunk_seeds [EPOCHS][MAX_LEVELS],
    input  logic         [ SEED_W-1:0] short2_seeds[EPOCHS][MAX_LEVELS],
    input  logic         [ SEED_W-1:0] short3_seeds[EPOCHS][MAX_LEVELS],
    output lane_detect_t               detect
);

  localparam int unsigned SHORT1_DEPTH = EPOCHS << SHORT1_ADDR_W;

  logic fits_1;
  logic fits_2;
  logic fits_3;
  logic fits_4;

  assign fits_1 = lane_fits(window_meta.valid, window_meta.remaining, LANE, 1);
  assign fits_2 = lane_fits(window_meta.valid, window_meta.remaining, LANE, 2);
  assign fits_3 = lane_fits(window_meta.valid, window_meta.remaining, LANE, 3);
  assign fits_4 = lane_fits(window_meta.valid, window_meta.remaining, LANE, 4);

  // ---------------------------------------------------------------------------
  // Chunk

  /* verilator lint_off UNUSEDSIGNAL */  // the hit implies it
  logic chunk_result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic chunk_result_hit;
  logic [CHUNK_ADDR_W-1:0] chunk_result_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // stored keys are compared inside the lookup
  chunk_item_t chunk_result_item;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_lookup #(
      .ADDR_W     (CHUNK_ADDR_W),
      .KEY_BITS   (CHUNK_KEY_W),
      .ITEM_W     (CHUNK_ITEM_W),
      .TABLE_ID   (TABLE_CHUNK),
      .ISSUE_DELAY(DETECT_STAGES - CHUNK_LATENCY),
      .HOLD_RESULT(1'b0)
  ) u_chunk (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (fits_4),
      .issue_epoch (window_meta.epoch),
      .issue_key   (lane_bytes),
      .result_valid(chunk_result_valid),
      .result_hit  (chunk_result_hit),
      .result_addr (chunk_result_addr),
      .result_item (chunk_result_item),
      .table_write (table_write),
      .seeds       (chunk_seeds)
  );

  // ---------------------------------------------------------------------------
  // Short 2 and short 3

  logic short2_result_valid;
  logic short2_result_hit;
  logic [SHORT2_ADDR_W-1:0] short2_result_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // stored keys are compared inside the lookup
  short_item_t short2_result_item;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_lookup #(
      .ADDR_W     (SHORT2_ADDR_W),
      .KEY_BITS   (SHORT_KEY_W),
      .ITEM_W     (SHORT_ITEM_W),
      .TABLE_ID   (TABLE_SHORT2),
      .ISSUE_DELAY(DETECT_STAGES - SHORT2_LATENCY - 1)
  ) u_short2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (fits_2),
      .issue_epoch (window_meta.epoch),
      .issue_key   ({8'h00, lane_bytes[15:0]}),
      .result_valid(short2_result_valid),
      .result_hit  (short2_result_hit),
      .result_addr (short2_result_addr),
      .result_item (short2_result_item),
      .table_write (table_write),
      .seeds       (short2_seeds)
  );

  logic short3_result_valid;
  logic short3_result_hit;
  logic [SHORT3_ADDR_W-1:0] short3_result_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // stored keys are compared inside the lookup
  short_item_t short3_result_item;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_lookup #(
      .ADDR_W     (SHORT3_ADDR_W),
      .KEY_BITS   (SHORT_KEY_W),
      .ITEM_W     (SHORT_ITEM_W),
      .TABLE_ID   (TABLE_SHORT3),
      .ISSUE_DELAY(DETECT_STAGES - SHORT3_LATENCY - 1)
  ) u_short3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (fits_3),
      .issue_epoch (window_meta.epoch),
      .issue_key   (lane_bytes[23:0]),
      .result_valid(short3_result_valid),
      .result_hit  (short3_result_hit),
      .result_addr (short3_result_addr),
      .result_item (short3_result_item),
      .table_write (table_write),
      .seeds       (short3_seeds)
  );

  // ---------------------------------------------------------------------------
  // Short 1 direct table, epoch in the address MSB

  logic short1_issue_valid;
  logic [8:0] short1_issue_data;
  logic short1_result_valid_q;
  short1_item_t short1_read_data;
  logic short1_write_en_q;
  logic [SHORT1_ADDR_W:0] short1_write_addr_q;
  short1_item_t short1_write_data_q;

  mgd_engine_delay #(
      .DEPTH(DETECT_STAGES - SHORT1_LATENCY - 1),
      .WIDTH(9)
  ) u_short1_issue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fits_1),
      .in_data  ({window_meta.epoch, lane_bytes[7:0]}),
      .out_valid(short1_issue_valid),
      .out_data (short1_issue_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short1_write_en_q <= 1'b0;
      short1_result_valid_q <= 1'b0;
    end else begin
      short1_write_en_q <= table_write.valid && (table_write.table_id == TABLE_SHORT1) &&
          (table_write.section == TABLE_SECTION_ITEMS);
      short1_result_valid_q <= short1_issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    short1_write_addr_q <= {table_write.epoch, table_write.word[SHORT1_ADDR_W-1:0]};
    short1_write_data_q <= table_write.data[SHORT1_ITEM_W-1:0];
  end

  mgd_ram_1r1w #(
      .DEPTH(SHORT1_DEPTH),
      .WIDTH(SHORT1_ITEM_W)
  ) u_short1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .read_en   (short1_issue_valid),
      .read_addr (short1_issue_data),
      .read_data (short1_read_data),
      .write_en  (short1_write_en_q),
      .write_addr(short1_write_addr_q),
      .write_data(short1_write_data_q)
  );

  // ---------------------------------------------------------------------------
  // Detect stage

  logic [7:0] first_byte;
  logic first_byte_valid;
  logic [31:0] chunk_bytes;
  /* verilator lint_off UNUSEDSIGNAL */  // the chunk fits wherever the lookup was issued
  logic chunk_bytes_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mgd_engine_delay #(
      .DEPTH(DETECT_STAGES - 1),
      .WIDTH(8)
  ) u_first_byte (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fits_1),
      .in_data  (lane_bytes[7:0]),
      .out_valid(first_byte_valid),
      .out_data (first_byte)
  );

  mgd_engine_delay #(
      .DEPTH(DETECT_STAGES),
      .WIDTH(32)
  ) u_chunk_bytes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fits_4),
      .in_data  (lane_bytes),
      .out_valid(chunk_bytes_valid),
      .out_data (chunk_bytes)
  );

  // Detect registers of the short detectors and the first byte
  logic short2_hit_q;
  logic short3_hit_q;
  logic short2_out_valid_q;
  logic short3_out_valid_q;
  logic [SHORT2_ADDR_W-1:0] short2_id_q;
  logic [SHORT3_ADDR_W-1:0] short3_id_q;
  sig_out_t short2_out_q;
  sig_out_t short3_out_q;
  sig_out_t short1_out_q;
  logic [7:0] first_byte_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short2_hit_q <= 1'b0;
      short3_hit_q <= 1'b0;
      short2_out_valid_q <= 1'b0;
      short3_out_valid_q <= 1'b0;
      short1_out_q <= '0;
      first_byte_q <= 8'h00;
    end else begin
      short2_hit_q <= short2_result_valid && short2_result_hit;
      short3_hit_q <= short3_result_valid && short3_result_hit;
      short2_out_valid_q <= short2_result_valid && short2_result_hit &&
          short2_result_item.out.valid;
      short3_out_valid_q <= short3_result_valid && short3_result_hit &&
          short3_result_item.out.valid;
      short1_out_q <= short1_result_valid_q ? short1_read_data.out : '0;
      first_byte_q <= first_byte_valid ? first_byte : 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    short2_id_q  <= short2_result_addr;
    short3_id_q  <= short3_result_addr;
    short2_out_q <= short2_result_item.out;
    short3_out_q <= short3_result_item.out;
  end

  // The chunk hit implies its valid, both being set from the same stage
  always_comb begin
    detect.chunk_hit = chunk_result_hit;
    detect.chunk_start = chunk_result_hit && chunk_result_item.start;
    detect.chunk_state = chunk_result_item.state;
    detect.chunk_id = chunk_result_addr;
    detect.chunk_bytes = chunk_bytes;
    detect.short2_hit = short2_hit_q;
    detect.short2_id = short2_id_q;
    detect.short2_out = short2_out_q;
    detect.short2_out.valid = short2_out_valid_q;
    detect.short3_hit = short3_hit_q;
    detect.short3_id = short3_id_q;
    detect.short3_out = short3_out_q;
    detect.short3_out.valid = short3_out_valid_q;
    detect.short1_out = short1_out_q;
    detect.first_byte = first_byte_q;
  end

endmodule
