rtl/mgd_pkg.sv
-f rtl/common/common.f
rtl/engine/mgd_chain_step.sv
dv/checkers/mgd_ram_sp_chk.sv
dv/checkers/mgd_chain_step_chk.sv
dv/unit/engine/tb_chain_step.sv
