// Two-port RAM wrapper, one read port and one write port
//
// Read data appears in the cycle after the read and is undefined in every
// other cycle. A read and a write of the same address in one cycle return
// the old data. Reset clears the read qualifier and never the array. Arrays
// over 4,096 bits are placed as the PDK's 1R1W register file macros at
// synthesis and smaller ones stay as flops; this body is the model of both.
module mgd_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              read_en,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_data_q;
  logic read_valid_q;

  // Array
  always_ff @(posedge clk) begin
    if (write_en) begin
      mem[write_addr] <= write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_data_q <= mem[read_addr];
    end
  end

  // Read data qualifier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_en;
    end
  end

  assign read_data = read_valid_q ? read_data_q : 'x;

endmodule
