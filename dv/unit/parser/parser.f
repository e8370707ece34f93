rtl/mgd_pkg.sv
rtl/common/mgd_fifo.sv
-f rtl/parser/parser.f
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_parser_chk.sv
dv/unit/parser/tb_parser.sv
