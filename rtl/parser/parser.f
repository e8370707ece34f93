// top: mgd_parser
rtl/parser/mgd_parser_pkg.sv
rtl/parser/mgd_parser_capture.sv
rtl/parser/mgd_parser_ip.sv
rtl/parser/mgd_parser_ext.sv
rtl/parser/mgd_parser_l4.sv
rtl/parser/mgd_parser.sv
