// top: mgd_flow_tracker mgd_flow_queue
rtl/flow/mgd_flow_pkg.sv
rtl/flow/mgd_flow_hash.sv
rtl/flow/mgd_flow_index.sv
rtl/flow/mgd_flow_sweep.sv
rtl/flow/mgd_flow_dram.sv
rtl/flow/mgd_flow_cache.sv
rtl/flow/mgd_flow_side.sv
rtl/flow/mgd_flow_tracker.sv
rtl/flow/mgd_flow_queue.sv
