rtl/common/mgd_reset_sync.sv
dv/checkers/mgd_reset_sync_chk.sv
dv/unit/common/tb_reset_sync.sv
