// Banked table that returns WAYS consecutive entries from any base, one
// read a cycle. Entry w sits in bank w mod WAYS, so the entries base to
// base + WAYS - 1 fall in different banks and are read together, then
// rotated back into list order. Each bank holds both epochs.
module mgd_list_memory
  import mgd_pkg::*;
#(
    parameter int unsigned ENTRIES = 4096,
    parameter int unsigned WAYS = 8,
    parameter int unsigned WIDTH = 74,
    parameter table_id_e TABLE_ID = TABLE_STATE_LIST,
    localparam int unsigned ADDR_W = $clog2(ENTRIES),
    localparam int unsigned WAY_W = $clog2(WAYS),
    localparam int unsigned ROW_W = ADDR_W - WAY_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 read_valid,
    input  logic                                 read_epoch,
    input  logic         [ADDR_W-1:0]            read_base,
    output logic         [  WAYS-1:0][WIDTH-1:0] read_entries,
    input  table_write_t                         table_write
);

  // Write register
  logic write_valid_q;
  logic write_epoch_q;
  logic [ADDR_W-1:0] write_word_q;
  logic [WIDTH-1:0] write_data_q;
  logic write_take;

  assign write_take = table_write.valid && (table_write.table_id == TABLE_ID) &&
      (table_write.section == TABLE_SECTION_ITEMS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_take;
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      write_epoch_q <= table_write.epoch;
      write_word_q  <= table_write.word[ADDR_W-1:0];
      write_data_q  <= table_write.data[WIDTH-1:0];
    end
  end

  // Banks
  logic [WAY_W-1:0] base_bank;
  logic [ROW_W-1:0] base_row;
  logic [WAY_W-1:0] base_bank_q;
  logic [WIDTH-1:0] bank_data[WAYS];

  assign base_bank = read_base[WAY_W-1:0];
  assign base_row  = read_base[ADDR_W-1:WAY_W];

  for (genvar b = 0; b < WAYS; b++) begin : g_bank
    logic [ROW_W-1:0] read_row;

    // Banks below the base bank hold the entries that wrapped into the next row
    assign read_row = base_row + ROW_W'(b < int'(base_bank));

    mgd_tribica_epoch_ram #(
        .DEPTH(1 << ROW_W),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .read_en    (read_valid),
        .read_epoch (read_epoch),
        .read_addr  (read_row),
        .read_data  (bank_data[b]),
        .write_en   (write_valid_q && (write_word_q[WAY_W-1:0] == WAY_W'(b))),
        .write_epoch(write_epoch_q),
        .write_addr (write_word_q[ADDR_W-1:WAY_W]),
        .write_data (write_data_q)
    );
  end

  // Rotation into list order
  always_ff @(posedge clk) begin
    if (read_valid) begin
      base_bank_q <= base_bank;
    end
  end

  always_comb begin
    for (int i = 0; i < WAYS; i++) begin
      read_entries[i] = bank_data[WAY_W'(base_bank_q+WAY_W'(i))];
    end
  end

endmodule
