[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
exec -expect-return 0 -- sed -i -e "s/BANK_CELLS = 1024;/BANK_CELLS = 8;/" -e "s/PKT_GEN_W = 16;/PKT_GEN_W = 2;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "BANK_CELLS = 8;" mgd_pkg.sv
read_slang mgd_pkg.sv mgd_ram_1r1w.sv mgd_fifo.sv mgd_buffer_free_list.sv free_list_formal.sv --top free_list_formal
prep -top free_list_formal

[files]
rtl/mgd_pkg.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_fifo.sv
rtl/buffer/mgd_buffer_free_list.sv
dv/formal/free_list_formal.sv
