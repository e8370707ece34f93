+define+MGD_CFG_PNR
+define+ENGINE_SLICE
rtl/mgd_pkg.sv
-f rtl/common/common.f
-f rtl/verdict/verdict.f
-f rtl/engine/engine.f
dv/checkers/mgd_ram_sp_chk.sv
dv/checkers/mgd_chain_step_chk.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_tribica_epoch_ram_chk.sv
dv/checkers/mgd_tribica_lookup_chk.sv
dv/checkers/mgd_verdict_unit_chk.sv
dv/checkers/mgd_scan_feeder_chk.sv
dv/checkers/mgd_engine_queue_chk.sv
dv/checkers/mgd_chain_resolver_chk.sv
dv/checkers/mgd_engine_slice_chk.sv
dv/unit/engine/tb_engine.sv
