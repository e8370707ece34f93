[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
exec -expect-return 0 -- sed -i -e "s/BANKS = 8;/BANKS = 2;/" -e "s/BANK_CELLS = 1024;/BANK_CELLS = 2;/" -e "s/PKT_GEN_W = 16;/PKT_GEN_W = 2;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "BANK_CELLS = 2;" mgd_pkg.sv
read_slang -D MGD_CFG_PNR -D MGD_SLICES=1 mgd_pkg.sv mgd_dispatch_pkg.sv mgd_ram_1r1w.sv mgd_dispatch_order.sv order_formal.sv --top order_formal
prep -top order_formal

[files]
rtl/mgd_pkg.sv
rtl/dispatch/mgd_dispatch_pkg.sv
rtl/common/mgd_ram_1r1w.sv
rtl/dispatch/mgd_dispatch_order.sv
dv/formal/order_formal.sv
