// top: mgd_dispatcher mgd_dispatch_policy
rtl/dispatch/mgd_dispatch_pkg.sv
rtl/dispatch/mgd_dispatch_ready_list.sv
rtl/dispatch/mgd_dispatch_select.sv
rtl/dispatch/mgd_dispatch_order.sv
rtl/dispatch/mgd_dispatch_policy.sv
rtl/dispatch/mgd_dispatch_jobs.sv
rtl/dispatch/mgd_dispatcher.sv
