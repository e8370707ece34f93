// top: mgd_verdict_unit
rtl/verdict/mgd_verdict_pkg.sv
rtl/verdict/mgd_verdict_tree.sv
rtl/verdict/mgd_verdict_unit.sv
