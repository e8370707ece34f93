// top: mgd_regs
rtl/regs/mgd_regs.sv
