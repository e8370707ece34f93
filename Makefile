# Mangalia-DPI checks. The commands of the synthesis, layout, simulation and
# equivalence tools stand in tools/tools.mk.

SHELL := /bin/bash

UNITS := common parser buffer dispatch release engine verdict table regs alert flow
PACKAGE := rtl/mgd_pkg.sv
COMMON_LIST := rtl/common/common.f
TOP_LISTS := rtl/mgd_top.f rtl/mgd_top_pnr.f

# A unit folder that holds RTL must have its own file list
UNIT_LISTS := $(foreach unit,$(UNITS),$(if $(wildcard rtl/$(unit)/*.sv),rtl/$(unit)/$(unit).f))
LINT_LISTS := $(if $(wildcard $(TOP_LISTS)),$(TOP_LISTS),$(UNIT_LISTS))
ELAB_LISTS := $(if $(wildcard rtl/top/*.sv),rtl/mgd_top.f,$(UNIT_LISTS))

# JOBS is the number of processes that test and mutants keep busy. A build
# compiles with BUILD_JOBS processes and takes up to that many of them. A
# mutant build mostly hits the compiler cache, so it compiles with one.
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
BUILD_JOBS ?= $(shell echo $$(( $(NPROC) < 4 ? $(NPROC) : 4 )))
MUTANT_BUILD_JOBS ?= 1

# A subset for a quick run, for example make test TEST_FILTER='^parser_'
TEST_FILTER ?=
MUTANT_IDS ?=
TEST_MUTANTS ?=

# Runs a command for every top of every list in $(1), with $$sources and
# $$top set. Top-level lists name the package themselves and build mgd_top.
# A unit list holds its own folder's files and names its tops in a first line
# "// top: mgd_xxx"; the package and the wrappers are read ahead of it.
define for_each_top
status=0; \
for list in $(1); do \
  if [ ! -f $$list ]; then echo "missing file list $$list"; status=1; continue; fi; \
  tops=$$(sed -n '1s|^// top:||p' $$list); \
  case $$list in \
    rtl/mgd_top*.f) sources="-f $$list"; tops=mgd_top ;; \
    $(COMMON_LIST)) sources="$(PACKAGE) -f $$list" ;; \
    *) sources="$(PACKAGE) -f $(COMMON_LIST) -f $$list" ;; \
  esac; \
  if [ -z "$$tops" ]; then echo "$$list: first line must be '// top: mgd_xxx'"; status=1; fi; \
  for top in $$tops; do \
    echo "== $$top ($$list)"; began=$$SECONDS; \
    $(2) || { echo "FAILED $$top ($$list)"; status=1; }; \
    echo "-- $$top ($$list) $$((SECONDS - began)) s"; \
  done; \
done; \
exit $$status
endef

.PHONY: ci lint test model formal mutants clean

# lint and elab run beside test, each on one core, with the output of each
# target kept together. The mutants run inside the test runner, each once the
# build of its own test has filled the compiler cache, so they share the
# cores with the long top-level runs.
ci:
	@$(MAKE) --no-print-directory -k -j 3 --output-sync=target lint elab test TEST_MUTANTS=1

lint:
	@$(call for_each_top,$(LINT_LISTS),verilator --lint-only -Wall --quiet $$sources --top-module $$top && slang -q -Werror $$sources --top $$top)

# The reference model's own tests run on one core beside the simulations and
# print when they end.
test:
	@status=0; mkdir -p build; \
	if [ -d dv/ref/tests ]; then \
	  (cd dv/ref && python3 -m pytest -q tests) >build/pytest.log 2>&1 & pytest_pid=$$!; \
	fi; \
	MAKEFLAGS= python3 dv/run_tests.py -j $(JOBS) --build-jobs $(BUILD_JOBS) \
	  --generate dv/unit/slice/gen_slice.py \
	  $(if $(TEST_FILTER),--filter '$(TEST_FILTER)') \
	  $(if $(TEST_MUTANTS),--mutants --mutant-build-jobs $(MUTANT_BUILD_JOBS)) \
	  $(if $(MUTANT_IDS),--mutant-ids '$(MUTANT_IDS)') \
	  --summary build/sim/summary.txt --save-times build/sim/run_times.txt || status=1; \
	if [ -n "$${pytest_pid:-}" ]; then \
	  wait $$pytest_pid || status=1; \
	  cat build/pytest.log; \
	fi; \
	exit $$status

model:
	bash dv/murphi/run.sh

# Proofs of dv/formal, then one unit test of each proven unit in four-state
# simulation with the checkers bound, each run as TEST,DUT. A run listed in
# dv/known_failures.txt as poppy_TEST is reported and does not fail the target.
FORMAL_SIM_TESTS ?= buffer_small,mgd_packet_buffer release_random,mgd_release \
  dispatch_random,mgd_dispatcher flow_basic,mgd_flow_tracker

formal:
	@status=0; \
	dv/formal/run.sh || status=1; \
	for run in $(FORMAL_SIM_TESTS); do \
	  test=$${run%,*}; \
	  if ! $(MAKE) --no-print-directory sim-poppy TEST=$$test DUT=$${run#*,}; then \
	    if grep -q "^poppy_$$test " dv/known_failures.txt; then \
	      echo "KNOWN FAILURE $$test (four-state), listed in dv/known_failures.txt"; \
	    else \
	      status=1; \
	    fi; \
	  fi; \
	done; \
	exit $$status

mutants:
	MAKEFLAGS= python3 dv/mutants/run.py -j $(JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  $(if $(MUTANT_IDS),--ids '$(MUTANT_IDS)')

clean:
	rm -rf build

include tools/tools.mk
