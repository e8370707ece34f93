rtl/mgd_pkg.sv
rtl/regs/mgd_regs.sv
dv/unit/regs/tb_regs.sv
dv/checkers/mgd_regs_chk.sv
