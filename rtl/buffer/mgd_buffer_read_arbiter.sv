// Per-bank read arbitration of the packet buffer
//
// Every reader names one cell, so each bank arbitrates only among the readers
// that want it. An urgent reader (an engine down to its last cell of
// look-ahead) wins over the others; otherwise all readers share the bank
// round-robin. A bank that the writer holds this cycle grants nothing.
module mgd_buffer_read_arbiter
  import mgd_pkg::*;
#(
    parameter  int unsigned READERS  = SLICES + 1,
    localparam int unsigned READER_W = $clog2(READERS)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [ READERS-1:0] reader_arbiter_valid,
    input  logic [ READERS-1:0] reader_arbiter_urgent,
    input  logic [  BANK_W-1:0] reader_arbiter_bank  [READERS],
    input  logic [   BANKS-1:0] writer_arbiter_hold,
    output logic [ READERS-1:0] arbiter_reader_grant,
    output logic [   BANKS-1:0] arbiter_bank_read,
    output logic [READER_W-1:0] arbiter_bank_reader  [  BANKS]
);

  logic enable_q;
  logic [READER_W-1:0] pointer_q[BANKS];
  logic [READERS-1:0] bank_request[BANKS];
  logic [READERS-1:0] bank_urgent[BANKS];
  logic [READERS-1:0] bank_pick[BANKS];
  logic [BANKS-1:0] bank_found;
  logic [READER_W-1:0] bank_winner[BANKS];

  // Grants start one cycle after reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        bank_request[bank][reader] = reader_arbiter_valid[reader]
            && (reader_arbiter_bank[reader] == BANK_W'(bank));
      end
      bank_urgent[bank] = bank_request[bank] & reader_arbiter_urgent;
      bank_pick[bank]   = (bank_urgent[bank] != '0) ? bank_urgent[bank] : bank_request[bank];
    end

    // Round-robin from the pointer: first at or above it, else the lowest
    always_comb begin
      bank_found[bank]  = 1'b0;
      bank_winner[bank] = '0;
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if (!bank_found[bank] && bank_pick[bank][reader]
            && (READER_W'(reader) >= pointer_q[bank])) begin
          bank_found[bank]  = 1'b1;
          bank_winner[bank] = READER_W'(reader);
        end
      end
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if (!bank_found[bank] && bank_pick[bank][reader]) begin
          bank_found[bank]  = 1'b1;
          bank_winner[bank] = READER_W'(reader);
        end
      end
    end

    assign arbiter_bank_read[bank]   = enable_q && bank_found[bank] && !writer_arbiter_hold[bank];
    assign arbiter_bank_reader[bank] = bank_winner[bank];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pointer_q[bank] <= '0;
      end else if (arbiter_bank_read[bank]) begin
        pointer_q[bank] <= (32'(bank_winner[bank]) == READERS - 1) ? '0 : bank_winner[bank] + 1'b1;
      end
    end
  end

  // Grants back to the readers
  always_comb begin
    arbiter_reader_grant = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if (arbiter_bank_read[bank] && (bank_winner[bank] == READER_W'(reader))) begin
          arbiter_reader_grant[reader] = 1'b1;
        end
      end
    end
  end

endmodule
