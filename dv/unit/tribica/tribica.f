rtl/mgd_pkg.sv
rtl/common/mgd_ram_sp.sv
rtl/engine/mgd_tribica_epoch_ram.sv
rtl/engine/mgd_tribica_loader.sv
rtl/engine/mgd_tribica_lookup.sv
dv/checkers/mgd_ram_sp_chk.sv
dv/checkers/mgd_tribica_epoch_ram_chk.sv
dv/checkers/mgd_tribica_lookup_chk.sv
dv/unit/tribica/tb_tribica_harness.sv
dv/unit/tribica/tb_tribica.sv
