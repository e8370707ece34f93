rtl/mgd_pkg.sv
rtl/common/mgd_ram_1r1w.sv
-f rtl/alert/alert.f
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_alert_queue_chk.sv
dv/checkers/mgd_alert_dma_chk.sv
dv/checkers/mgd_alert_writer_chk.sv
dv/unit/alert/tb_alert.sv
