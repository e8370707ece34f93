rtl/mgd_pkg.sv
rtl/common/mgd_ram_sp.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_fifo.sv
rtl/buffer/mgd_buffer_free_list.sv
rtl/buffer/mgd_buffer_writer.sv
rtl/buffer/mgd_buffer_read_arbiter.sv
rtl/buffer/mgd_buffer_free_walker.sv
rtl/buffer/mgd_packet_buffer.sv
rtl/release/mgd_egress_queue.sv
rtl/release/mgd_release.sv
rtl/release/mgd_egress.sv
dv/checkers/mgd_ram_sp_chk.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_buffer_writer_chk.sv
dv/checkers/mgd_buffer_free_list_chk.sv
dv/checkers/mgd_buffer_free_walker_chk.sv
dv/checkers/mgd_packet_buffer_chk.sv
dv/checkers/mgd_release_chk.sv
dv/checkers/mgd_egress_chk.sv
+incdir+dv/unit/common
dv/unit/release/tb_egress.sv
