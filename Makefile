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
# mutant takes one, and compiles only the files it changes in its test's build.
NPROC := $(shell nproc)
JOBS ?= $(NPROC)
BUILD_JOBS ?= $(shell echo $$(( $(NPROC) < 4 ? $(NPROC) : 4 )))

# A subset for a quick run, for example make test TEST_FILTER='^parser_'
TEST_FILTER ?=
MUTANT_IDS ?=
comma := ,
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

.PHONY: ci lint test rate coverage coverage-report model formal mutants mutant-proofs clean

# Every check of CI runs side by side with its lines prefixed by its name and
# printed at once, so that a log cut off early still shows each failure. Each
# target's status lands in build/ci/, and the last lines give one verdict a
# target. The test runner also runs the mutants and writes the coverage data
# that coverage-report then merges.
CI_TARGETS := lint elab test coverage-report
CI_TARGETS += formal
CI_FAILURE_LINES := ^(FAIL|FAILED|BUILD FAILED|GENERATOR FAILED|MUTANT|error|missing)

ci:
	@rm -rf build/ci; mkdir -p build/ci; \
	$(MAKE) --no-print-directory -k -j $(words $(CI_TARGETS)) $(addprefix ci-,$(CI_TARGETS)) \
	  TEST_MUTANTS=1 COVERAGE=1; \
	status=0; \
	for target in $(CI_TARGETS); do \
	  read -r code seconds <build/ci/$$target.status 2>/dev/null || { code=missing; seconds=0; }; \
	  if [ "$$code" = 0 ]; then echo "ci: $$target passed in $$seconds s"; continue; fi; \
	  status=1; echo "ci: $$target FAILED (exit status $$code) in $$seconds s"; \
	  grep -E '$(CI_FAILURE_LINES)' build/ci/$$target.log 2>/dev/null | tail -n 8 | sed 's/^/    /'; \
	done >build/ci/verdicts.txt; \
	cat build/ci/verdicts.txt; \
	exit $$status

.PHONY: $(addprefix ci-,$(CI_TARGETS))
$(addprefix ci-,$(CI_TARGETS)): ci-%:
	@began=$$SECONDS; \
	$(MAKE) --no-print-directory $* 2>&1 | tee build/ci/$*.log | sed -u 's/^/[$*] /'; \
	code=$${PIPESTATUS[0]}; \
	echo "$$code $$((SECONDS - began))" >build/ci/$*.status; \
	echo "[$*] ended with exit status $$code after $$((SECONDS - began)) s"

# Coverage merges the data of the test run that ends before it
ci-coverage-report: ci-test

# Verilator and slang read the tops side by side, one run a core at most,
# each into its own log, and the logs are printed in order once all have ended
lint:
	@rm -rf build/lint; mkdir -p build/lint; \
	($(call for_each_top,$(LINT_LISTS),echo "$$top $$list $$sources" >>build/lint/tops.txt)) \
	  >build/lint/tops.log || { cat build/lint/tops.log; exit 1; }; \
	while read -r top list sources; do \
	  name=build/lint/$$top-$$(basename $$list .f); \
	  while [ "$$(jobs -rp | wc -l)" -ge $(NPROC) ]; do wait -n; done; \
	  (began=$$SECONDS; verilator --lint-only -Wall --quiet $$sources --top-module $$top \
	     >$$name.verilator.log 2>&1; echo "$$? $$((SECONDS - began))" >$$name.verilator.status) & \
	  while [ "$$(jobs -rp | wc -l)" -ge $(NPROC) ]; do wait -n; done; \
	  (began=$$SECONDS; slang -q -Werror $$sources --top $$top \
	     >$$name.slang.log 2>&1; echo "$$? $$((SECONDS - began))" >$$name.slang.status) & \
	done <build/lint/tops.txt; \
	wait; status=0; \
	for log in build/lint/*-*.log; do \
	  run=$$(basename $${log%.log}); \
	  read -r code seconds <$${log%.log}.status || { code=missing; seconds=0; }; \
	  cat $$log; echo "-- $$run $$seconds s"; \
	  if [ "$$code" != 0 ]; then echo "FAILED $$run (exit status $$code)"; status=1; fi; \
	done; \
	exit $$status

# Each generator runs only for the tests of the file lists that read its output
RUN_TESTS = python3 dv/run_tests.py -j $(JOBS) --build-jobs $(BUILD_JOBS) \
  --generate dv/unit/slice/gen_slice.py=dv/unit/slice/slice.f \
  --generate dv/tests/gen/gen_rate_cases.py=dv/tb/tb_top.f,dv/tb/tb_top_small.f \
  $(if $(TEST_FILTER),--filter '$(TEST_FILTER)')

# The reference model's own tests run on one core beside the simulations and
# print when they end.
test:
	@status=0; mkdir -p build; \
	if [ -d dv/ref/tests ]; then \
	  (cd dv/ref && python3 -m pytest -q tests) >build/pytest.log 2>&1 & pytest_pid=$$!; \
	fi; \
	MAKEFLAGS= $(RUN_TESTS) $(if $(COVERAGE),--coverage) \
	  $(if $(TEST_MUTANTS),--mutants) \
	  $(if $(MUTANT_IDS),--mutant-ids '$(MUTANT_IDS)') \
	  --summary build/sim/summary.txt --save-times build/sim/run_times.txt || status=1; \
	if [ -n "$${pytest_pid:-}" ]; then \
	  if wait $$pytest_pid; then cat build/pytest.log; \
	  else status=1; cat build/pytest.log; echo "FAIL reference model tests: $$(tail -n 1 build/pytest.log)"; fi; \
	fi; \
	exit $$status

# The long line-rate runs of the ten-slice top, outside CI. make test runs shorter
# versions of the same cases with the same checks. A long run takes more CPU time
# than the test target allows a test.
rate:
	@mkdir -p build; \
	python3 dv/tests/gen/gen_rate_cases.py --long >build/gen_rate_long.log 2>&1 || \
	  { cat build/gen_rate_long.log; echo "GENERATOR FAILED dv/tests/gen/gen_rate_cases.py --long"; exit 1; }; \
	MAKEFLAGS= $(RUN_TESTS) --tests-file dv/tb/rate_tests.txt --timeout 7200 \
	  --summary build/sim/rate_summary.txt

# Line and branch coverage of rtl/ and the checkers' cover points, from every
# test except the ten-slice top's (see dv/run_tests.py). coverage-report only
# merges and checks the data of the last coverage run.
coverage:
	@mkdir -p build; status=0; \
	MAKEFLAGS= $(RUN_TESTS) --coverage --measured-only --summary build/sim/summary.txt || status=1; \
	python3 dv/coverage_report.py || status=1; \
	exit $$status

coverage-report:
	@python3 dv/coverage_report.py

model:
	bash dv/murphi/run.sh

# Proofs of dv/formal, then one unit test of each proven unit in four-state
# simulation with the checkers bound, each run as TEST,DUT. The two-slice top
# runs with every register and RAM word at x (DUT x), so that a read of an
# unknown address or an unknown control after reset fails its checker. A run
# listed in dv/known_failures.txt as poppy_TEST is reported and does not fail
# the target.
FORMAL_SIM_TESTS ?= buffer_small,mgd_packet_buffer release_random,mgd_release \
  dispatch_random,mgd_dispatcher flow_basic,mgd_flow_tracker top_flow_header_mix,x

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
	MAKEFLAGS= python3 dv/mutants/run.py -j $(JOBS) --build-jobs $(BUILD_JOBS) \
	  $(if $(MUTANT_IDS),--ids '$(MUTANT_IDS)')

# Equivalence proofs of the surviving mutants whose status starts with
# "proved:", or of MUTANT_IDS. The mutant runner also runs a row's proof
# whenever the row survives its test.
mutant-proofs:
	python3 dv/mutants/prove_equivalent.py $(if $(MUTANT_IDS),$(subst $(comma), ,$(MUTANT_IDS)),--proved)

clean:
	rm -rf build

include tools/tools.mk
