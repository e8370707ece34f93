// Top-level testbench around the synthesized make pnr top. The checkers and
// the flow tracker probe bind into RTL modules, which a flat netlist lacks.
+define+MGD_CFG_PNR
rtl/mgd_pkg.sv
+incdir+dv/tb
dv/tb/mgd_tb_if.sv
dv/tb/mgd_tb_pkg.sv
dv/tb/tb_top.sv
