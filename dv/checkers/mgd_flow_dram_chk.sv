// Bound checker of mgd_flow_dram: DRAM addresses of write-backs and misses, and
// reads held behind write-backs of their record
module mgd_flow_dram_chk
  import mgd_pkg::*;
  import mgd_flow_pkg::*;
#(
    parameter int unsigned PENDING = 2 * (1 << DRAM_ID_W)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [  DRAM_ADDR_W-1:0] table_base,
    input logic                     miss_alloc,
    input logic [       MISS_W-1:0] miss_free_index,
    input logic [FLOW_RECORD_W-1:0] miss_alloc_record,
    input logic                     writeback_reserve,
    input logic [FLOW_RECORD_W-1:0] writeback_record,
    input logic                     writeback_data_valid,
    input logic [  DRAM_ADDR_W-1:0] dram_awaddr,
    input logic                     dram_awvalid,
    input logic                     dram_awready,
    input logic [    DRAM_ID_W-1:0] dram_awid,
    input logic [    DRAM_ID_W-1:0] dram_bid,
    input logic                     dram_bvalid,
    input logic                     dram_bready,
    input logic [      PENDING-1:0] pending_match_check,
    input logic [    DRAM_ID_W-1:0] dram_arid,
    input logic [  DRAM_ADDR_W-1:0] dram_araddr,
    input logic                     dram_arvalid,
    input logic                     dram_arready
);

  localparam int unsigned EXPECT = 8;
  localparam int unsigned EXPECT_W = $clog2(EXPECT);
  localparam int unsigned WRITE_IDS = 1 << DRAM_ID_W;

  function automatic logic [DRAM_ADDR_W-1:0] expected_address(
      input logic [DRAM_ADDR_W-1:0] base, input logic [FLOW_RECORD_W-1:0] record);
    return base + DRAM_ADDR_W'(record) * DRAM_ADDR_W'(FLOW_RECORD_BYTES);
  endfunction

  // Write-back records in reservation order, the order of their write addresses
  logic [FLOW_RECORD_W-1:0] write_record[EXPECT];
  logic [EXPECT_W-1:0] write_head;
  logic [EXPECT_W-1:0] write_tail;
  logic [EXPECT_W:0] write_count;
  int unsigned data_owed;
  logic aw_take;

  assign aw_take = dram_awvalid && dram_awready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_head  <= '0;
      write_tail  <= '0;
      write_count <= '0;
      data_owed   <= 0;
    end else begin
      if (writeback_reserve) begin
        write_record[write_tail] <= writeback_record;
        write_tail <= write_tail + 1'b1;
      end
      if (aw_take) begin
        write_head <= write_head + 1'b1;
      end
      write_count <= write_count + (EXPECT_W + 1)'(writeback_reserve) - (EXPECT_W + 1)'(aw_take);
      data_owed   <= data_owed + int'(writeback_reserve) - int'(writeback_data_valid);
    end
  end

  // Record of each open miss, by read ID
  logic [FLOW_RECORD_W-1:0] miss_record[FLOW_MISSES];

  always_ff @(posedge clk) begin
    if (miss_alloc) begin
      miss_record[miss_free_index] <= miss_alloc_record;
    end
  end

  // Write-backs without a response: a count per record from its reservation,
  // and the records of each write ID in issue order for the responses
  int unsigned pending_count[logic [FLOW_RECORD_W-1:0]];
  logic [FLOW_RECORD_W-1:0] issued_record[WRITE_IDS][$];
  logic [FLOW_RECORD_W-1:0] answered_record;
  logic response_take;
  logic response_unissued;
  logic read_behind_write;

  assign response_take = dram_bvalid && dram_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_count.delete();
      for (int id = 0; id < WRITE_IDS; id++) begin
        issued_record[id].delete();
      end
      response_unissued <= 1'b0;
    end else begin
      response_unissued <= 1'b0;
      if (aw_take) begin
        issued_record[dram_awid].push_back(write_record[write_head]);
      end
      if (writeback_reserve) begin
        pending_count[writeback_record] = pending_count.exists(writeback_record) ?
            pending_count[writeback_record] + 1 : 1;
      end
      if (response_take) begin
        if (issued_record[dram_bid].size() == 0) begin
          response_unissued <= 1'b1;
        end else begin
          answered_record = issued_record[dram_bid].pop_front();
          if (pending_count[answered_record] == 1) begin
            pending_count.delete(answered_record);
          end else begin
            pending_count[answered_record] = pending_count[answered_record] - 1;
          end
        end
      end
    end
  end

  always_comb begin
    read_behind_write = dram_arvalid && pending_count.exists(miss_record[dram_arid]);
  end

  // The write address is computed the cycle after the reservation, and it
  // relies on the data never arriving in the reservation cycle
  a_data_after_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_data_valid |-> data_owed > 0);
  a_write_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(write_count) < EXPECT);
  a_aw_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> write_count != 0);

  // AXI orders no read behind a write, so a miss is read only once every
  // write-back of its record has its response
  a_read_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) !read_behind_write);
  // The check of a new miss waits on one table entry only, and a record has
  // at most one write-back in flight
  a_one_pending_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pending_match_check));
  a_response_issued :
  assert property (@(posedge clk) disable iff (!rst_n) !response_unissued);

  // Issued addresses
  a_aw_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> dram_awaddr == expected_address(
      table_base, write_record[write_head]
  ));
  a_ar_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_arvalid && dram_arready |->
      dram_araddr == expected_address(
      table_base, miss_record[dram_arid]
  ));

endmodule

bind mgd_flow_dram mgd_flow_dram_chk u_flow_dram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .table_base(table_base),
    .miss_alloc(miss_alloc),
    .miss_free_index(miss_free_index),
    .miss_alloc_record(miss_alloc_record),
    .writeback_reserve(writeback_reserve),
    .writeback_record(writeback_record),
    .writeback_data_valid(writeback_data_valid),
    .dram_awaddr(dram_awaddr),
    .dram_awvalid(dram_awvalid),
    .dram_awready(dram_awready),
    .dram_awid(dram_awid),
    .dram_bid(dram_bid),
    .dram_bvalid(dram_bvalid),
    .dram_bready(dram_bready),
    .pending_match_check(pending_match_check),
    .dram_arid(dram_arid),
    .dram_araddr(dram_araddr),
    .dram_arvalid(dram_arvalid),
    .dram_arready(dram_arready)
);
