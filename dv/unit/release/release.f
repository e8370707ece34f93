rtl/mgd_pkg.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_fifo.sv
rtl/release/mgd_egress_queue.sv
rtl/release/mgd_release.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_release_chk.sv
+incdir+dv/unit/common
dv/unit/release/tb_release.sv
