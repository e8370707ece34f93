// top: mgd_ram_sp mgd_ram_1r1w mgd_reset_sync mgd_fifo mgd_skid
rtl/common/mgd_ram_sp.sv
rtl/common/mgd_ram_1r1w.sv
rtl/common/mgd_reset_sync.sv
rtl/common/mgd_fifo.sv
rtl/common/mgd_skid.sv
