rtl/mgd_pkg.sv
rtl/common/mgd_fifo.sv
rtl/release/mgd_completion.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_completion_chk.sv
+incdir+dv/unit/common
dv/unit/release/tb_completion.sv
