dv/checkers/mgd_ram_sp_chk.sv
dv/checkers/mgd_ram_1r1w_chk.sv
dv/checkers/mgd_reset_sync_chk.sv
dv/checkers/mgd_fifo_chk.sv
dv/checkers/mgd_skid_chk.sv
dv/checkers/mgd_regs_chk.sv
dv/checkers/mgd_parser_chk.sv
dv/checkers/mgd_dispatch_ready_list_chk.sv
dv/checkers/mgd_dispatch_select_chk.sv
dv/checkers/mgd_dispatch_order_chk.sv
dv/checkers/mgd_dispatcher_chk.sv
dv/checkers/mgd_tribica_epoch_ram_chk.sv
dv/checkers/mgd_tribica_lookup_chk.sv
dv/checkers/mgd_verdict_unit_chk.sv
dv/checkers/mgd_buffer_writer_chk.sv
dv/checkers/mgd_buffer_free_list_chk.sv
dv/checkers/mgd_buffer_free_walker_chk.sv
dv/checkers/mgd_packet_buffer_chk.sv
dv/checkers/mgd_release_chk.sv
dv/checkers/mgd_completion_chk.sv
dv/checkers/mgd_egress_chk.sv
dv/checkers/mgd_scan_feeder_chk.sv
dv/checkers/mgd_engine_queue_chk.sv
dv/checkers/mgd_chain_step_chk.sv
dv/checkers/mgd_chain_resolver_chk.sv
dv/checkers/mgd_engine_slice_chk.sv
dv/checkers/mgd_table_manager_chk.sv
dv/checkers/mgd_alert_queue_chk.sv
dv/checkers/mgd_alert_dma_chk.sv
dv/checkers/mgd_alert_writer_chk.sv
dv/checkers/mgd_flow_cache_chk.sv
dv/checkers/mgd_flow_returns_chk.sv
dv/checkers/mgd_flow_tags_chk.sv
dv/checkers/mgd_flow_index_chk.sv
dv/checkers/mgd_flow_tracker_chk.sv
dv/checkers/mgd_flow_side_chk.sv
dv/checkers/mgd_flow_dram_chk.sv
dv/checkers/mgd_carry_pacer_chk.sv
dv/checkers/mgd_flow_queue_chk.sv
