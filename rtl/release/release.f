// top: mgd_release mgd_egress
rtl/release/mgd_release.sv
rtl/release/mgd_egress.sv
