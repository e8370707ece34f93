// Bound checker of mgd_tribica_epoch_ram
module mgd_tribica_epoch_ram_chk (
    input logic clk,
    input logic rst_n,
    input logic read_en,
    input logic read_epoch,
    input logic write_en,
    input logic write_epoch
);

  // Controls known
  a_read_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(read_en));
  a_write_en_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(write_en));
  a_read_epoch_known :
  assert property (@(posedge clk) disable iff (!rst_n) read_en |-> !$isunknown(read_epoch));
  a_write_epoch_known :
  assert property (@(posedge clk) disable iff (!rst_n) write_en |-> !$isunknown(write_epoch));

  // Table load never meets a lookup on one epoch bank
  a_no_epoch_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_en && write_en |-> read_epoch != write_epoch);

endmodule

bind mgd_tribica_epoch_ram mgd_tribica_epoch_ram_chk u_tribica_epoch_ram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_en    (read_en),
    .read_epoch (read_epoch),
    .write_en   (write_en),
    .write_epoch(write_epoch)
);
