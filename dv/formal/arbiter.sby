[options]
mode prove

[engines]
abc pdr

[script]
read_slang mgd_pkg.sv mgd_buffer_read_arbiter.sv arbiter_formal.sv --top arbiter_formal
prep -top arbiter_formal

[files]
rtl/mgd_pkg.sv
rtl/buffer/mgd_buffer_read_arbiter.sv
dv/formal/arbiter_formal.sv
