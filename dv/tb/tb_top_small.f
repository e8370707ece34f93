// Modules inlined: the whole top then compiles and runs faster than kept apart
-finline
+define+MGD_CFG_PNR
+define+MGD_TB_PRELOAD
-f rtl/mgd_top.f
-f dv/checkers/checkers.f
+incdir+dv/tb
dv/tb/mgd_tb_if.sv
dv/tb/mgd_tb_pkg.sv
dv/tb/tb_flow_probe.sv
dv/tb/tb_table_preload.sv
dv/tb/tb_rate_probe.sv
dv/tb/tb_top.sv
