rtl/common/mgd_ram_sp.sv
rtl/common/mgd_ram_1r1w.sv
dv/checkers/mgd_ram_sp_chk.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/unit/common/tb_ram_harness.sv
dv/unit/common/tb_rams.sv
