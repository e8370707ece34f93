// Reset check around the synthesized make pnr top
+define+MGD_CFG_PNR
rtl/mgd_pkg.sv
dv/gate/tb_gate_top.sv
