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
  logic [READERS-1:0] after_last_q[BANKS];
  logic [READERS-1:0] bank_request[BANKS];
  logic [READERS-1:0] bank_urgent[BANKS];
  logic [READERS-1:0] bank_pick[BANKS];
  logic [READERS-1:0] bank_grant[BANKS];

  // First set bit of a request vector, one-hot
  function automatic logic [READERS-1:0] first_one(input logic [READERS-1:0] request);
    logic [READERS-1:0] below;
    below = '0;
    for (int unsigned reader = 1; reader < READERS; reader++) begin
      below[reader] = below[reader-1] || request[reader-1];
    end
    return request & ~below;
  endfunction

  // Grants start one cycle after reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic [READERS-1:0] above;
    logic [READERS-1:0] winner;

    always_comb begin
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        bank_request[bank][reader] = reader_arbiter_valid[reader]
            && (reader_arbiter_bank[reader] == BANK_W'(bank));
      end
      bank_urgent[bank] = bank_request[bank] & reader_arbiter_urgent;
      bank_pick[bank]   = (bank_urgent[bank] != '0) ? bank_urgent[bank] : bank_request[bank];
    end

    // Round-robin: first reader after the last winner, else the lowest
    assign above = bank_pick[bank] & after_last_q[bank];
    assign winner = (above != '0) ? first_one(above) : first_one(bank_pick[bank]);

    assign arbiter_bank_read[bank] = enable_q && (bank_pick[bank] != '0)
        && !writer_arbiter_hold[bank];
    assign bank_grant[bank] = arbiter_bank_read[bank] ? winner : '0;

    always_comb begin
      arbiter_bank_reader[bank] = '0;
      for (int unsigned reader = 0; reader < READERS; reader++) begin
        if (winner[reader])
          arbiter_bank_reader[bank] = arbiter_bank_reader[bank] | READER_W'(reader);
      end
    end

    // Readers strictly above the winner go first next time
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        after_last_q[bank] <= '1;
      end else if (arbiter_bank_read[bank]) begin
        for (int unsigned reader = 0; reader < READERS; reader++) begin
          after_last_q[bank][reader] <= (winner & ((READERS'(1) << reader) - 1'b1)) != '0;
        end
      end
    end
  end

  // Grants back to the readers
  always_comb begin
    arbiter_reader_grant = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      arbiter_reader_grant = arbiter_reader_grant | bank_grant[bank];
    end
  end

endmodule
