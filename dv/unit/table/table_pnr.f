+define+MGD_CFG_PNR
rtl/mgd_pkg.sv
-f rtl/table/table.f
dv/checkers/mgd_table_manager_chk.sv
dv/unit/table/tb_table.sv
