// top: mgd_scan_engine mgd_chain_resolver
rtl/engine/mgd_engine_pkg.sv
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
rtl/engine/mgd_engine_slice.sv
