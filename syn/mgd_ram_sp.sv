// Single-port RAM wrapper, synthesis view
//
// Synthesis reads this file in place of the wrapper in rtl/common. Arrays
// over 4,096 bits become one mgd_macro_sp black box, which synthesis times
// with the clock-to-output delay and setup of the ASAP7 fakeram macros.
// Smaller arrays stay flops, written exactly as in the simulation model.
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

  localparam int unsigned MACRO_BITS = 4096;

  if (DEPTH * WIDTH > MACRO_BITS) begin : g_macro
    mgd_macro_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_data_q;
    logic read_valid_q;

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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= en && !we;
      end
    end

    assign rdata = read_valid_q ? read_data_q : 'x;
  end

endmodule
