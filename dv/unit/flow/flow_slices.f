+define+MGD_CFG_PNR
+define+MGD_SLICES=10
rtl/mgd_pkg.sv
rtl/common/mgd_fifo.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_skid.sv
-f rtl/flow/flow.f
+incdir+dv/tb
dv/tb/mgd_tb_if.sv
dv/tb/mgd_tb_pkg.sv
+incdir+dv/unit/flow
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_skid_chk.sv
dv/checkers/mgd_flow_cache_chk.sv
dv/checkers/mgd_flow_returns_chk.sv
dv/checkers/mgd_flow_tags_chk.sv
dv/checkers/mgd_flow_index_chk.sv
dv/checkers/mgd_flow_tracker_chk.sv
dv/checkers/mgd_flow_dram_chk.sv
dv/checkers/mgd_flow_side_chk.sv
dv/unit/flow/tb_flow_tracker.sv
