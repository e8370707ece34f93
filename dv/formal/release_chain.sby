[options]
mode bmc
depth 22
# time-out: 1800


[engines]
abc bmc3

[script]
exec -expect-return 0 -- sed -i -e "s/BANKS = 8;/BANKS = 2;/" -e "s/BANK_CELLS = 1024;/BANK_CELLS = 2;/" -e "s/PKT_GEN_W = 16;/PKT_GEN_W = 2;/" -e "s/PKT_LEN_W = 14;/PKT_LEN_W = 2;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "BANK_CELLS = 2;" mgd_pkg.sv
read_slang -D RELEASE_ONE_FLOW -D MGD_CFG_PNR -D MGD_SLICES=1 mgd_pkg.sv mgd_ram_1r1w.sv mgd_fifo.sv mgd_egress_queue.sv mgd_release.sv release_formal.sv --top release_formal
prep -top release_formal

[files]
rtl/mgd_pkg.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_fifo.sv
rtl/release/mgd_egress_queue.sv
rtl/release/mgd_release.sv
dv/formal/release_formal.sv
