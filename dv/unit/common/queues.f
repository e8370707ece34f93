rtl/common/mgd_fifo.sv
rtl/common/mgd_skid.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_skid_chk.sv
dv/unit/common/tb_queue_harness.sv
dv/unit/common/tb_queues.sv
