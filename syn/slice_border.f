// top: mgd_slice_border
-f rtl/verdict/verdict.f
-f rtl/engine/engine.f
rtl/buffer/mgd_buffer_read_arbiter.sv
syn/mgd_slice_border.sv
