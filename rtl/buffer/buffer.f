// top: mgd_packet_buffer
rtl/buffer/mgd_buffer_free_list.sv
rtl/buffer/mgd_buffer_writer.sv
rtl/buffer/mgd_buffer_read_arbiter.sv
rtl/buffer/mgd_buffer_free_walker.sv
rtl/buffer/mgd_packet_buffer.sv
