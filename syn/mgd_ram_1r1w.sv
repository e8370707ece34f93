// Two-port RAM wrapper, synthesis view
//
// Synthesis reads this file in place of the wrapper in rtl/common. Arrays
// over 4,096 bits become one mgd_macro_1r1w black box, timed like the ASAP7
// fakeregfile macros. Smaller arrays stay flops, written exactly as in the
// simulation model.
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

  localparam int unsigned MACRO_BITS = 4096;

  if (DEPTH * WIDTH > MACRO_BITS) begin : g_macro
    mgd_macro_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk      (clk),
        .ren_in   (read_en),
        .raddr_in (read_addr),
        .rdata_out(read_data),
        .wen_in   (write_en),
        .waddr_in (write_addr),
        .wdata_in (write_data)
    );

  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_data_q;
    logic read_valid_q;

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

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= read_en;
      end
    end

    assign read_data = read_valid_q ? read_data_q : 'x;
  end

endmodule
