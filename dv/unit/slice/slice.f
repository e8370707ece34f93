+define+MGD_CFG_PNR
rtl/mgd_pkg.sv
rtl/common/mgd_ram_sp.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_fifo.sv
rtl/common/mgd_skid.sv
rtl/verdict/mgd_verdict_pkg.sv
rtl/verdict/mgd_verdict_tree.sv
rtl/verdict/mgd_verdict_unit.sv
-f rtl/engine/engine.f
dv/checkers/mgd_ram_sp_chk.sv
dv/checkers/mgd_chain_step_chk.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_skid_chk.sv
dv/checkers/mgd_tribica_epoch_ram_chk.sv
dv/checkers/mgd_tribica_lookup_chk.sv
dv/checkers/mgd_verdict_unit_chk.sv
dv/checkers/mgd_scan_feeder_chk.sv
dv/checkers/mgd_engine_queue_chk.sv
dv/unit/slice/tb_engine_slice.sv
