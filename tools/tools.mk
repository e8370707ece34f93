# Commands of the synthesis, layout, simulation and equivalence tools

GATESYN ?= gatesyn
POPPY ?= poppy
POPPY_DIR ?= build/poppy

.PHONY: elab sim-poppy synth pnr

# Whole-design read that refuses latches, loops, undriven and multiply driven nets
elab:
	@$(call for_each_top,$(ELAB_LISTS),$(GATESYN) lint --top $$top --rules chip --no-latches $$sources)

# One registered test in four-state simulation, with a random start state in
# every instance of DUT: make sim-poppy TEST=name DUT=module. With DUT=x
# every register and RAM word starts at x instead.
sim-poppy:
	@POPPY="$(POPPY)" POPPY_DIR="$(POPPY_DIR)" tools/sim_poppy.sh "$(TEST)" "$(DUT)"

# Synthesis of each unit and of the top against the ASAP7 slow corner, at the
# clock of syn/mgd.sdc. Each run is name,top,file lists[,-G,PARAM=VALUE]
# [,-D,MACRO][,-T,REGISTERS]; the paths into the chain state registers, the
# one loop of the scan, are reported on their own. -D,MGD_CFG_PNR builds a
# unit at the make pnr sizes. The table of results, with the bits
# held in RAM macros, goes to build/synth/summary.txt. SYNTH_ONLY names the
# runs to make, as in `make synth SYNTH_ONLY="parser top_pnr"`. -K keeps a
# module whole, built once for all its instances, -W and -F report the paths
# into and out of more registers, and -P builds for a shorter period than the
# constraints. -S reads an overlay after syn/mgd.sdc, as in PNR_RUNS: the
# units with a long clock tree take syn/mgd_tree.sdc, and the tops take
# syn/mgd_raw_reset.sdc, since their rst_n is the raw reset. The slice_border
# run times the engine slice between registers that stand for its neighbours
# in the top.
# The full top keeps the engine slice, because flat it needs more memory than
# the machine can spare.
SYNTH_RUNS ?= \
  regs,mgd_regs,rtl/regs/regs.f \
  alert_dma,mgd_alert_dma,rtl/alert/alert.f,-S,syn/mgd_tree.sdc \
  parser,mgd_parser,rtl/parser/parser.f \
  dispatch_policy,mgd_dispatch_policy,rtl/dispatch/dispatch.f \
  dispatcher,mgd_dispatcher,rtl/dispatch/dispatch.f \
  dispatch_jobs,mgd_dispatch_jobs,rtl/dispatch/dispatch.f \
  release,mgd_release,rtl/release/release.f \
  completion,mgd_completion,rtl/release/release.f \
  egress,mgd_egress,rtl/release/release.f \
  table_manager,mgd_table_manager,rtl/table/table.f \
  verdict_unit,mgd_verdict_unit,rtl/verdict/verdict.f \
  packet_buffer,mgd_packet_buffer,rtl/buffer/buffer.f \
  tribica_lookup_14,mgd_tribica_lookup,rtl/engine/engine.f,-G,ADDR_W=14,-S,syn/mgd_tree.sdc \
  tribica_lookup_11,mgd_tribica_lookup,rtl/engine/engine.f,-G,ADDR_W=11 \
  chain_step,mgd_chain_step,rtl/engine/engine.f,-T,state_q* \
  chain_lane,mgd_chain_lane,rtl/engine/engine.f,-T,*u_step.state_q* \
  scan_lane,mgd_scan_lane,rtl/engine/engine.f,-S,syn/mgd_tree.sdc \
  chain_resolver,mgd_chain_resolver,rtl/engine/engine.f,-T,*u_step.state_q* \
  scan_engine,mgd_scan_engine,rtl/engine/engine.f \
  engine_slice,mgd_engine_slice,rtl/verdict/verdict.f,rtl/engine/engine.f,-T,*u_step.state_q* \
  slice_border,mgd_slice_border,syn/slice_border.f,-T,*u_step.state_q*,-F,border_slice_*,-W,slice_border_* \
  flow_tracker,mgd_flow_tracker,rtl/flow/flow.f \
  flow_tracker_pnr,mgd_flow_tracker,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  flow_cache_pnr,mgd_flow_cache,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  flow_tags_pnr,mgd_flow_tags,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  flow_entries_pnr,mgd_flow_entries,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  top_glue,mgd_top_glue,rtl/mgd_top.f \
  flow_c0_pnr,mgd_flow_c0,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  flow_pool_pnr,mgd_flow_pool,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  flow_glue_pnr,mgd_flow_glue,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  top_pnr,mgd_top,rtl/mgd_top_pnr.f,-T,*u_step.state_q*,-W,*u_parser.walk_state*,-S,syn/mgd_raw_reset.sdc \
  top_pnr_kept,mgd_top,rtl/mgd_top_pnr.f,-T,*u_step.state_q*,-W,*u_parser.walk_state*,-K,mgd_engine_slice,-S,syn/mgd_raw_reset.sdc \
  top,mgd_top,rtl/mgd_top.f,-T,*u_step.state_q*,-W,*u_parser.walk_state*,-K,mgd_engine_slice,-S,syn/mgd_raw_reset.sdc

synth:
	@set -f; status=0; rm -f build/synth/summary.txt; mkdir -p build/synth; \
	for run in $(SYNTH_RUNS); do \
	  IFS=, read -r -a words <<<"$$run"; \
	  if [ -n "$(SYNTH_ONLY)" ] && [[ " $(SYNTH_ONLY) " != *" $${words[0]} "* ]]; then continue; fi; \
	  echo "== synth $${words[0]} ($${words[1]})"; \
	  GATESYN="$(GATESYN)" tools/synth.sh "$${words[@]}" || status=1; \
	  cat "build/synth/$${words[0]}/summary.txt" >>build/synth/summary.txt 2>/dev/null \
	    || echo "$${words[0]}|no result" >>build/synth/summary.txt; \
	done; \
	echo "name|configuration|cells|registers|slack_ps|startpoint|endpoint|seconds|macro_shapes|ideal_slack_ps|chain_state_slack_ps|peak_memory|ram_bits"; \
	cat build/synth/summary.txt; \
	if awk -F'|' '$$5 !~ /^-?[0-9]+$$/ || $$5 < 0 { missed = 1 } END { exit !missed }' build/synth/summary.txt; then \
	  echo "synth: a run failed or missed the clock"; status=1; \
	fi; \
	exit $$status

# Layout of each block on ASAP7 under the OpenROAD flow, with laypnr as its
# OpenROAD, from a synthesis of its own, then an equivalence check of the
# routed netlist against the RTL. Each run is name,top,file lists
# [,-G,PARAM=VALUE][,-D,MACRO][,-U,CORE_UTILIZATION][,-S,OVERLAY]; the units
# with more port bits than a die at the default 40 % can place run at a lower
# utilization or take the die of pnr/RUN.mk, where a run has such a file,
# -D,MGD_CFG_PNR builds a unit at the make pnr sizes, and the
# units whose RAM macros give them a long clock tree read syn/mgd_tree.sdc
# after the constraints, and the reset synchronizer syn/mgd_raw_reset.sdc.
# The chain resolver, over 200,000 cells at the make pnr sizes, is laid out
# in its parts: one run for each of its four lanes (chain_lane and
# chain_lane_1 to chain_lane_3, by LANE) and one for its packet records
# (chain_records). The resolver itself holds no register, and every path
# between its parts starts at a register.
# Runs go side by side as the pnr target below says. The table goes to
# build/pnr/summary.txt, in the order of the list. PNR_ONLY names
# the runs to make, with their gate-level tests, as in
# `make pnr PNR_ONLY="alert_dma chain_step"`.
PNR_RUNS ?= \
  dispatch_policy,mgd_dispatch_policy,rtl/dispatch/dispatch.f \
  release,mgd_release,rtl/release/release.f \
  chain_step,mgd_chain_step,rtl/engine/engine.f,-S,syn/mgd_tree.sdc \
  tribica_lookup_11,mgd_tribica_lookup,rtl/engine/engine.f,-G,ADDR_W=11 \
  tribica_lookup_14,mgd_tribica_lookup,rtl/engine/engine.f,-G,ADDR_W=14,-S,syn/mgd_tree.sdc \
  egress,mgd_egress,rtl/release/release.f \
  completion,mgd_completion,rtl/release/release.f,-U,1.4 \
  alert_dma,mgd_alert_dma,rtl/alert/alert.f,-S,syn/mgd_tree.sdc \
  table_manager,mgd_table_manager,rtl/table/table.f,-U,12 \
  scan_lane,mgd_scan_lane,rtl/engine/engine.f,-S,syn/mgd_tree.sdc \
  dispatcher,mgd_dispatcher,rtl/dispatch/dispatch.f \
  regs,mgd_regs,rtl/regs/regs.f \
  parser,mgd_parser,rtl/parser/parser.f \
  release_pnr,mgd_release,rtl/release/release.f,-D,MGD_CFG_PNR \
  packet_buffer,mgd_packet_buffer,rtl/buffer/buffer.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  verdict_unit,mgd_verdict_unit,rtl/verdict/verdict.f,-D,MGD_CFG_PNR,-U,18,-S,syn/mgd_tree.sdc \
  scan_engine,mgd_scan_engine,rtl/engine/engine.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  chain_lane,mgd_chain_lane,rtl/engine/engine.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  chain_lane_1,mgd_chain_lane,rtl/engine/engine.f,-D,MGD_CFG_PNR,-G,LANE=1,-S,syn/mgd_tree.sdc \
  chain_lane_2,mgd_chain_lane,rtl/engine/engine.f,-D,MGD_CFG_PNR,-G,LANE=2,-S,syn/mgd_tree.sdc \
  chain_lane_3,mgd_chain_lane,rtl/engine/engine.f,-D,MGD_CFG_PNR,-G,LANE=3,-S,syn/mgd_tree.sdc \
  chain_records,mgd_chain_records,rtl/engine/engine.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  flow_queue,mgd_flow_queue,rtl/flow/flow.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  flow_sweep,mgd_flow_sweep,rtl/flow/flow.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  flow_side,mgd_flow_side,rtl/flow/flow.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  flow_age,mgd_flow_age,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,6 \
  flow_park,mgd_flow_park,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,5,-S,syn/mgd_tree.sdc \
  flow_c1,mgd_flow_c1,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,7,-S,syn/mgd_tree.sdc \
  flow_dram,mgd_flow_dram,rtl/flow/flow.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  flow_returns,mgd_flow_returns,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,7,-S,syn/mgd_tree.sdc \
  flow_hash,mgd_flow_hash,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  flow_index,mgd_flow_index,rtl/flow/flow.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  flow_tags,mgd_flow_tags,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,30 \
  flow_entries,mgd_flow_entries,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,30 \
  flow_index_skid,mgd_skid,rtl/flow/flow.f,-D,MGD_CFG_PNR,-G,WIDTH=723,-U,20 \
  flow_out_queue,mgd_fifo,rtl/flow/flow.f,-D,MGD_CFG_PNR,-G,DEPTH=4,-G,WIDTH=530,-U,30 \
  flow_c0,mgd_flow_c0,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,7,-S,syn/mgd_tree.sdc \
  flow_pool,mgd_flow_pool,rtl/flow/flow.f,-D,MGD_CFG_PNR \
  flow_glue,mgd_flow_glue,rtl/flow/flow.f,-D,MGD_CFG_PNR,-U,20 \
  carry_pacer,mgd_carry_pacer,rtl/mgd_top_pnr.f \
  top_glue,mgd_top_glue,rtl/mgd_top.f \
  dispatcher_pnr,mgd_dispatcher,rtl/dispatch/dispatch.f,-D,MGD_CFG_PNR \
  dispatch_jobs_pnr,mgd_dispatch_jobs,rtl/dispatch/dispatch.f,-D,MGD_CFG_PNR \
  table_manager_pnr,mgd_table_manager,rtl/table/table.f,-D,MGD_CFG_PNR,-U,12 \
  alert_dma_pnr,mgd_alert_dma,rtl/alert/alert.f,-D,MGD_CFG_PNR,-S,syn/mgd_tree.sdc \
  dispatch_policy_pnr,mgd_dispatch_policy,rtl/dispatch/dispatch.f,-D,MGD_CFG_PNR \
  completion_pnr,mgd_completion,rtl/release/release.f,-D,MGD_CFG_PNR,-U,1.4 \
  egress_pnr,mgd_egress,rtl/release/release.f,-D,MGD_CFG_PNR \
  regs_pnr,mgd_regs,rtl/regs/regs.f,-D,MGD_CFG_PNR \
  parser_pnr,mgd_parser,rtl/parser/parser.f,-D,MGD_CFG_PNR \
  reset_sync,mgd_reset_sync,rtl/common/common.f,-S,syn/mgd_raw_reset.sdc \
  verdict_queue_pnr,mgd_engine_queue,rtl/engine/engine.f,-G,DEPTH=32,-G,WIDTH=502

# Routed netlists run from unknown register state through reset, with the
# PDK's cell models. Each test is run,testbench top,files.
PNR_GATE_TESTS ?= \
  dispatch_policy,tb_gate_dispatch_policy,rtl/mgd_pkg.sv,rtl/dispatch/mgd_dispatch_pkg.sv,dv/gate/tb_gate_dispatch_policy.sv \
  egress,tb_gate_egress,rtl/mgd_pkg.sv,dv/gate/tb_gate_egress.sv \
  release_pnr,tb_gate_release,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_release.sv \
  packet_buffer,tb_gate_packet_buffer,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_packet_buffer.sv \
  verdict_unit,tb_gate_verdict_unit,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_verdict_unit.sv \
  scan_engine,tb_gate_scan_engine,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/engine/mgd_engine_pkg.sv,dv/gate/tb_gate_scan_engine.sv \
  chain_lane,tb_gate_chain_lane,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/engine/mgd_engine_pkg.sv,dv/gate/tb_gate_chain_lane.sv \
  chain_lane_1,tb_gate_chain_lane,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/engine/mgd_engine_pkg.sv,dv/gate/tb_gate_chain_lane.sv \
  chain_lane_2,tb_gate_chain_lane,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/engine/mgd_engine_pkg.sv,dv/gate/tb_gate_chain_lane.sv \
  chain_lane_3,tb_gate_chain_lane,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/engine/mgd_engine_pkg.sv,dv/gate/tb_gate_chain_lane.sv \
  chain_records,tb_gate_chain_records,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/engine/mgd_engine_pkg.sv,dv/gate/tb_gate_chain_records.sv \
  flow_queue,tb_gate_flow_queue,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_flow_queue.sv \
  flow_sweep,tb_gate_flow_sweep,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_sweep.sv \
  flow_side,tb_gate_flow_side,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_side.sv \
  flow_age,tb_gate_flow_age,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_age.sv \
  flow_park,tb_gate_flow_park,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_park.sv \
  flow_c1,tb_gate_flow_c1,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_c1.sv \
  flow_dram,tb_gate_flow_dram,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_dram.sv \
  flow_returns,tb_gate_flow_returns,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_returns.sv \
  flow_hash,tb_gate_flow_hash,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_hash.sv \
  flow_index,tb_gate_flow_index,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_index.sv \
  flow_tags,tb_gate_flow_tags,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_tags.sv \
  flow_entries,tb_gate_flow_entries,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_entries.sv \
  flow_index_skid,tb_gate_flow_index_skid,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_flow_index_skid.sv \
  flow_out_queue,tb_gate_flow_out_queue,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_flow_out_queue.sv \
  flow_c0,tb_gate_flow_c0,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_c0.sv \
  flow_pool,tb_gate_flow_pool,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_pool.sv \
  flow_glue,tb_gate_flow_glue,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/flow/mgd_flow_pkg.sv,dv/gate/tb_gate_flow_glue.sv \
  carry_pacer,tb_gate_carry_pacer,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_carry_pacer.sv \
  dispatcher_pnr,tb_gate_dispatcher,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/dispatch/mgd_dispatch_pkg.sv,dv/gate/tb_gate_dispatcher.sv \
  alert_dma_pnr,tb_gate_alert_dma,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_alert_dma.sv \
  dispatch_policy_pnr,tb_gate_dispatch_policy,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,rtl/dispatch/mgd_dispatch_pkg.sv,dv/gate/tb_gate_dispatch_policy.sv \
  egress_pnr,tb_gate_egress,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_egress.sv \
  regs_pnr,tb_gate_regs,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_regs.sv \
  table_manager_pnr,tb_gate_table_manager,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_table_manager.sv \
  parser_pnr,tb_gate_parser,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_parser.sv \
  completion_pnr,tb_gate_completion,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_completion.sv \
  reset_sync,tb_gate_reset_sync,dv/gate/tb_gate_reset_sync.sv \
  verdict_queue_pnr,tb_gate_verdict_queue,+define+MGD_CFG_PNR,rtl/mgd_pkg.sv,dv/gate/tb_gate_verdict_queue.sv

# One top-level test on the synthesized netlist of the make pnr top: synth
# run,file list,testbench top,plusargs. It runs in Poppy with every register
# and macro word started at a random value, because Verilator's two-state
# build of the netlist needs more memory than the machine has
# (GATE_TOP_SIM=verilator still selects it). PNR_TOP_RESET runs the same
# netlist in Poppy from x, with every register and macro word unknown, through
# reset and the clears after it, and needs every control output known.
# The runs of SYNTH_RUNS they name are synthesized again first when a netlist
# is missing or older than a source, list or constraints file in rtl/ or syn/.
# Both run last, and with PNR_ONLY only if that names top_gate.
PNR_TOP_TEST ?= top_pnr_kept,dv/gate/tb_top_gate.f,tb_top,+case=flow_split_slices,+seed=45,+dram_latency=60,+dram_reorder=1
PNR_TOP_RESET ?= top_pnr_kept,dv/gate/tb_gate_top.f,tb_gate_top
GATE_TOP_SIM ?= poppy

# Layouts run PNR_JOBS at a time, each on PNR_CORES cores, and one starts
# only while PNR_FREE_GB of memory is free. A run of PNR_ALONE starts once
# every other has ended and runs alone, because it takes most of the memory.
# Each run's output goes to build/pnr/RUN.log and is printed when it ends.
PNR_CORES ?= 2
PNR_JOBS ?= $(shell cores=$$(nproc); gb=$$(awk '/^MemTotal:/ { print int($$2 / 1048576) }' /proc/meminfo); \
  jobs=$$(( cores / $(PNR_CORES) < gb / 8 ? cores / $(PNR_CORES) : gb / 8 )); echo $$(( jobs > 0 ? jobs : 1 )))
PNR_FREE_GB ?= 6
PNR_ALONE ?=

pnr:
	@set -f; status=0; rm -f build/pnr/summary.txt; mkdir -p build/pnr; names=(); \
	free_gb() { awk '/^MemAvailable:/ { print int($$2 / 1048576) }' /proc/meminfo; }; \
	layout() { \
	  GATESYN="$(GATESYN)" PNR_CORES=$(PNR_CORES) tools/pnr.sh "$$@" >build/pnr/$$1.log 2>&1; \
	  echo $$? >build/pnr/$$1.status; echo "-- pnr $$1 ended"; cat build/pnr/$$1.log; \
	}; \
	for run in $(PNR_RUNS); do \
	  IFS=, read -r -a words <<<"$$run"; \
	  if [ -n "$(PNR_ONLY)" ] && [[ " $(PNR_ONLY) " != *" $${words[0]} "* ]]; then continue; fi; \
	  names+=("$${words[0]}"); rm -f build/pnr/$${words[0]}.status; \
	  if [[ " $(PNR_ALONE) " == *" $${words[0]} "* ]]; then \
	    wait; echo "== pnr $${words[0]} ($${words[1]}), alone"; layout "$${words[@]}"; continue; \
	  fi; \
	  while [ "$$(jobs -rp | wc -l)" -ge $(PNR_JOBS) ] || \
	      { [ "$$(jobs -rp | wc -l)" -gt 0 ] && [ "$$(free_gb)" -lt $(PNR_FREE_GB) ]; }; do \
	    wait -n || true; sleep 1; \
	  done; \
	  echo "== pnr $${words[0]} ($${words[1]})"; layout "$${words[@]}" & \
	done; \
	wait; \
	for name in "$${names[@]}"; do \
	  code=$$(cat build/pnr/$$name.status 2>/dev/null || echo missing); \
	  if [ "$$code" != 0 ]; then status=1; echo "FAILED pnr $$name (exit status $$code)"; fi; \
	  cat "build/pnr/$$name/summary.txt" >>build/pnr/summary.txt 2>/dev/null \
	    || echo "$$name||no result" >>build/pnr/summary.txt; \
	done; \
	for test in $(PNR_GATE_TESTS); do \
	  IFS=, read -r -a words <<<"$$test"; \
	  if [ -n "$(PNR_ONLY)" ] && [[ " $(PNR_ONLY) " != *" $${words[0]} "* ]]; then continue; fi; \
	  POPPY="$(POPPY)" tools/gate_poppy.sh "$${words[@]}" || status=1; \
	done; \
	if [ -z "$(PNR_ONLY)" ] || [[ " $(PNR_ONLY) " == *" top_gate "* ]]; then \
	  if [ -z "$(PNR_TOP_TEST)" ] || [ -z "$(PNR_TOP_RESET)" ]; then \
	    echo "FAIL top_gate (PNR_TOP_TEST and PNR_TOP_RESET must both name a run)"; status=1; \
	  fi; \
	  synthesized=" "; \
	  for top_test in "$(PNR_TOP_TEST)" "$(PNR_TOP_RESET)"; do \
	    IFS=, read -r -a words <<<"$$top_test"; \
	    netlist=build/synth/$${words[0]}/netlist.v; \
	    if [ -z "$${words[0]}" ] || [[ "$$synthesized" == *" $${words[0]} "* ]]; then continue; fi; \
	    synthesized="$$synthesized$${words[0]} "; \
	    for run in $(SYNTH_RUNS); do \
	      IFS=, read -r -a synth_words <<<"$$run"; \
	      if [ "$${synth_words[0]}" = "$${words[0]}" ] && \
	          { [ ! -f $$netlist ] || [ -n "$$(find rtl syn -newer $$netlist \
	            \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.sdc' \) -print -quit)" ]; }; then \
	        echo "== synth $${words[0]} for the top-level tests"; \
	        GATESYN="$(GATESYN)" tools/synth.sh "$${synth_words[@]}" || status=1; \
	      fi; \
	    done; \
	  done; \
	  if [ -n "$(PNR_TOP_TEST)" ]; then \
	    IFS=, read -r -a words <<<"$(PNR_TOP_TEST)"; \
	    GATE_TOP_SIM="$(GATE_TOP_SIM)" GATE_TOP_START=random tools/gate_top.sh "$${words[@]}" || status=1; \
	  fi; \
	  if [ -n "$(PNR_TOP_RESET)" ]; then \
	    IFS=, read -r -a words <<<"$(PNR_TOP_RESET)"; \
	    GATE_TOP_SIM=poppy GATE_TOP_START=x tools/gate_top.sh "$${words[@]}" || status=1; \
	  fi; \
	fi; \
	echo "name|top|synthesis_cells|layout_cells|macros|die_um|die_area_um2|setup_WC_ps|hold_WC_ps|setup_BC_ps|hold_BC_ps|drc|unrouted_nets|equivalence|synthesis_s|layout_s|equivalence_s|total_s|peak_MB|registers|ram_bits|setup_path_WC|hold_path_WC|setup_path_BC|hold_path_BC"; \
	cat build/pnr/summary.txt; \
	exit $$status

# Tools that come with the machine rather than from a package
.PHONY: tools-check
tools-check:
	@for tool in verilator slang gatesyn poppy laypnr eqcheck; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
