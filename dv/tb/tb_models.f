+incdir+dv/tb
dv/tb/mgd_tb_if.sv
dv/tb/mgd_tb_pkg.sv
dv/tb/tb_models.sv
