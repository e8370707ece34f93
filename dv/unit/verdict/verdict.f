rtl/mgd_pkg.sv
-f rtl/verdict/verdict.f
dv/checkers/mgd_verdict_unit_chk.sv
dv/unit/verdict/tb_verdict.sv
