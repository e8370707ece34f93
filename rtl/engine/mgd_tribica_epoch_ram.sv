// One TriBiCa table held once per epoch, in separate single-port RAMs. The
// table manager writes only the idle epoch and lookups read only epochs in
// use, so the two never meet on one RAM and a single port is enough.
module mgd_tribica_epoch_ram
  import mgd_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              read_en,
    input  logic              read_epoch,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_en,
    input  logic              write_epoch,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

  logic [WIDTH-1:0] bank_read_data[EPOCHS];
  logic read_epoch_q;

  // Epoch banks
  for (genvar e = 0; e < EPOCHS; e++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_en && (read_epoch == 1'(e));
    assign bank_write = write_en && (write_epoch == 1'(e));

    mgd_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (bank_read || bank_write),
        .we   (bank_write),
        .addr (bank_write ? write_addr : read_addr),
        .wdata(write_data),
        .rdata(bank_read_data[e])
    );
  end

  // Read data select
  always_ff @(posedge clk) begin
    if (read_en) begin
      read_epoch_q <= read_epoch;
    end
  end

  assign read_data = bank_read_data[read_epoch_q];

endmodule
