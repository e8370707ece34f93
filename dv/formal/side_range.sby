[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
exec -expect-return 0 -- sed -i -e "s/BANKS = 8;/BANKS = 2;/" -e "s/BANK_CELLS = 1024;/BANK_CELLS = 2;/" -e "s/PKT_GEN_W = 16;/PKT_GEN_W = 2;/" -e "s/FLOW_RECORD_W = 10;/FLOW_RECORD_W = 3;/" -e "s/FLOW_SET_W = 6;/FLOW_SET_W = 1;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "BANK_CELLS = 2;" mgd_pkg.sv
read_slang -D MGD_FORMAL_RANGE -D MGD_FLOW_TINY -D MGD_CFG_PNR -D MGD_SLICES=2 mgd_pkg.sv mgd_flow_pkg.sv mgd_ram_1r1w.sv mgd_flow_side.sv side_formal.sv --top side_formal
prep -top side_formal

[files]
rtl/mgd_pkg.sv
rtl/flow/mgd_flow_pkg.sv
rtl/common/mgd_ram_1r1w.sv
rtl/flow/mgd_flow_side.sv
dv/formal/side_formal.sv
