// top: mgd_release mgd_egress mgd_completion
rtl/release/mgd_release.sv
rtl/release/mgd_egress_queue.sv
rtl/release/mgd_egress.sv
rtl/release/mgd_completion.sv
