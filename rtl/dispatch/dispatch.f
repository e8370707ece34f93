// top: mgd_dispatcher
rtl/dispatch/mgd_dispatch_pkg.sv
rtl/dispatch/mgd_dispatch_ready_list.sv
rtl/dispatch/mgd_dispatch_select.sv
rtl/dispatch/mgd_dispatcher.sv
