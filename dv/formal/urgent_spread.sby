[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
exec -expect-return 0 -- sed -i -e "s/BANK_CELLS = 1024;/BANK_CELLS = 2;/" -e "s/PKT_GEN_W = 16;/PKT_GEN_W = 2;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "BANK_CELLS = 2;" mgd_pkg.sv
read_slang -D URGENT_BANKS_KEPT=3 -D MGD_CFG_PNR -D MGD_SLICES=10 --blackboxed-module mgd_buffer_free_list --blackboxed-module mgd_buffer_free_walker --blackboxed-module mgd_ram_sp --blackboxed-module mgd_ram_1r1w mgd_pkg.sv mgd_fifo.sv mgd_ram_1r1w.sv mgd_ram_sp.sv mgd_buffer_free_list.sv mgd_buffer_free_walker.sv mgd_buffer_writer.sv mgd_buffer_read_arbiter.sv mgd_packet_buffer.sv urgent_formal.sv --top urgent_formal
prep -top urgent_formal
flatten
cutpoint -blackbox
opt_clean

[files]
rtl/mgd_pkg.sv
rtl/common/mgd_fifo.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_ram_sp.sv
rtl/buffer/mgd_buffer_free_list.sv
rtl/buffer/mgd_buffer_free_walker.sv
rtl/buffer/mgd_buffer_writer.sv
rtl/buffer/mgd_buffer_read_arbiter.sv
rtl/buffer/mgd_packet_buffer.sv
dv/formal/urgent_formal.sv
