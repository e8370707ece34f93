[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
exec -expect-return 0 -- sed -i -e "s/BANKS = 8;/BANKS = 2;/" -e "s/BANK_CELLS = 1024;/BANK_CELLS = 2;/" -e "s/PKT_GEN_W = 16;/PKT_GEN_W = 2;/" mgd_pkg.sv
exec -expect-return 0 -- grep -q "BANK_CELLS = 2;" mgd_pkg.sv
read_slang -D MGD_CFG_PNR -D MGD_SLICES=1 --blackboxed-module mgd_scan_lane --blackboxed-module mgd_chain_resolver --blackboxed-module mgd_verdict_unit mgd_pkg.sv mgd_engine_pkg.sv mgd_verdict_pkg.sv mgd_table_image_pkg.sv mgd_fifo.sv mgd_ram_1r1w.sv mgd_ram_sp.sv mgd_table_manager.sv mgd_tribica_epoch_ram.sv mgd_tribica_loader.sv mgd_tribica_lookup.sv mgd_engine_delay.sv mgd_engine_queue.sv mgd_engine_lookup.sv mgd_scan_feeder.sv mgd_scan_lane.sv mgd_scan_engine.sv mgd_list_memory.sv mgd_chain_step.sv mgd_chain_lane.sv mgd_chain_records.sv mgd_chain_resolver.sv mgd_verdict_tree.sv mgd_verdict_unit.sv mgd_engine_slice.sv epoch_formal.sv --top slice_epoch_formal
prep -top slice_epoch_formal
flatten
cutpoint -blackbox
opt_clean
stat

[files]
rtl/mgd_pkg.sv
rtl/engine/mgd_engine_pkg.sv
rtl/verdict/mgd_verdict_pkg.sv
rtl/table/mgd_table_image_pkg.sv
rtl/common/mgd_fifo.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_ram_sp.sv
rtl/table/mgd_table_manager.sv
rtl/engine/mgd_tribica_epoch_ram.sv
rtl/engine/mgd_tribica_loader.sv
rtl/engine/mgd_tribica_lookup.sv
rtl/engine/mgd_engine_delay.sv
rtl/engine/mgd_engine_queue.sv
rtl/engine/mgd_engine_lookup.sv
rtl/engine/mgd_scan_feeder.sv
rtl/engine/mgd_scan_lane.sv
rtl/engine/mgd_scan_engine.sv
rtl/engine/mgd_list_memory.sv
rtl/engine/mgd_chain_step.sv
rtl/engine/mgd_chain_lane.sv
rtl/engine/mgd_chain_records.sv
rtl/engine/mgd_chain_resolver.sv
rtl/verdict/mgd_verdict_tree.sv
rtl/verdict/mgd_verdict_unit.sv
rtl/engine/mgd_engine_slice.sv
dv/formal/epoch_formal.sv
