// top: mgd_flow_tracker
rtl/flow/mgd_flow_tracker.sv
