// Single-port RAM wrapper
//
// One access per cycle: a read when en is high and we is low, a write when
// both are high. Read data appears in the cycle after the read and is
// undefined in every other cycle, so a write reads nothing (like the fakeram
// macros). Reset clears the read qualifier and never the array. Arrays over
// 4,096 bits are placed as the PDK's single-port macros at synthesis and
// smaller ones stay as flops; this body is the model of both.
module mgd_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] read_data_q;
  logic read_valid_q;

  // Array
  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_data_q <= mem[addr];
    end
  end

  // Read data qualifier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= en && !we;
    end
  end

  // Outside the cycle after a read the output is X, so a consumer that
  // samples it then sees random data in simulation.
  assign rdata = read_valid_q ? read_data_q : 'x;

endmodule
