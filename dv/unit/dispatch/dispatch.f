rtl/mgd_pkg.sv
rtl/common/mgd_fifo.sv
rtl/common/mgd_skid.sv
rtl/common/mgd_ram_1r1w.sv
-f rtl/dispatch/dispatch.f
rtl/flow/mgd_flow_queue.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_skid_chk.sv
dv/checkers/mgd_dispatch_order_chk.sv
dv/checkers/mgd_dispatcher_chk.sv
dv/checkers/mgd_dispatch_ready_list_chk.sv
dv/checkers/mgd_dispatch_select_chk.sv
dv/checkers/mgd_flow_queue_chk.sv
dv/unit/dispatch/tb_dispatcher.sv
