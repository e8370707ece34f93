// Formal environment of the packet buffer's read arbiter
module arbiter_formal
  import mgd_pkg::*;
#(
    parameter  int unsigned READERS  = SLICES + 1,
    localparam int unsigned READER_W = $clog2(READERS)
) (
    input logic               clk,
    input logic [READERS-1:0] reader_arbiter_valid,
    input logic [READERS-1:0] reader_arbiter_urgent,
    input logic [ BANK_W-1:0] reader_arbiter_bank  [READERS],
    input logic [  BANKS-1:0] writer_arbiter_hold
);

  // An urgent reader waits for at most this many cycles in which the writer
  // leaves its bank free, one for each other engine
  localparam int unsigned URGENT_FREE_WAIT_MAX = SLICES - 1;

  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  logic [READERS-1:0] arbiter_reader_grant;
  logic [BANKS-1:0] arbiter_bank_read;
  logic [READER_W-1:0] arbiter_bank_reader[BANKS];

  mgd_buffer_read_arbiter #(
      .READERS(READERS)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .reader_arbiter_valid(reader_arbiter_valid),
      .reader_arbiter_urgent(reader_arbiter_urgent),
      .reader_arbiter_bank(reader_arbiter_bank),
      .writer_arbiter_hold(writer_arbiter_hold),
      .arbiter_reader_grant(arbiter_reader_grant),
      .arbiter_bank_read(arbiter_bank_read),
      .arbiter_bank_reader(arbiter_bank_reader)
  );

  // Readers: a request stays on its bank until granted, and egress is
  // never urgent
  // Grants start one cycle after reset ends
  logic grants_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) grants_on_q <= 1'b0;
    else grants_on_q <= 1'b1;
  end

  logic [READERS-1:0] stall_q;
  logic [BANK_W-1:0] bank_q[READERS];
  logic [3:0] free_wait_q[READERS];

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    logic waiting;

    assign waiting = reader_arbiter_valid[reader] && reader_arbiter_urgent[reader]
        && !arbiter_reader_grant[reader];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stall_q[reader] <= 1'b0;
        free_wait_q[reader] <= '0;
      end else begin
        stall_q[reader] <= reader_arbiter_valid[reader] && !arbiter_reader_grant[reader];
        if (!waiting) begin
          free_wait_q[reader] <= '0;
        end else if (grants_on_q && !writer_arbiter_hold[reader_arbiter_bank[reader]]
            && free_wait_q[reader] != '1) begin
          free_wait_q[reader] <= free_wait_q[reader] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) bank_q[reader] <= reader_arbiter_bank[reader];

    always_comb begin
      if (rst_n && stall_q[reader]) begin
        assume (reader_arbiter_valid[reader] && reader_arbiter_bank[reader] == bank_q[reader]);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_urgent_free_wait : assert (32'(free_wait_q[reader]) <= URGENT_FREE_WAIT_MAX);
      end
    end
  end

  always_comb assume (!reader_arbiter_urgent[READERS-1]);

endmodule
