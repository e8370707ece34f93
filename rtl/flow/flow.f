// top: mgd_flow_tracker mgd_flow_queue
rtl/flow/mgd_flow_pkg.sv
rtl/flow/mgd_flow_hash.sv
rtl/flow/mgd_flow_pool.sv
rtl/flow/mgd_flow_index.sv
rtl/flow/mgd_flow_sweep.sv
rtl/flow/mgd_flow_dram.sv
rtl/flow/mgd_flow_tags.sv
rtl/flow/mgd_flow_entries.sv
rtl/flow/mgd_flow_age.sv
rtl/flow/mgd_flow_park.sv
rtl/flow/mgd_flow_returns.sv
rtl/flow/mgd_flow_c1.sv
rtl/flow/mgd_flow_c0.sv
rtl/flow/mgd_flow_cache.sv
rtl/flow/mgd_flow_side.sv
rtl/flow/mgd_flow_glue.sv
rtl/flow/mgd_flow_tracker.sv
rtl/flow/mgd_flow_queue.sv
