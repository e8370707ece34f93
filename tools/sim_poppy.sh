#!/usr/bin/env bash
# Run one test of dv/**/tests.txt under Poppy with a two-state random DUT, or
# with every register and RAM word at x when DUT is x
set -euo pipefail

test_name=${1:?usage: sim_poppy.sh TEST DUT}
dut=${2:?usage: sim_poppy.sh TEST DUT}
poppy=${POPPY:-poppy}
out_dir=${POPPY_DIR:-build/poppy}

cd "$(dirname "$0")/.."
line=$(find dv -name tests.txt -exec cat {} + | awk -v name="$test_name" '$1 == name')
if [ -z "$line" ]; then
  echo "sim-poppy: no test named $test_name" >&2
  exit 1
fi
read -r _ filelist top plusargs <<<"$line"
seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$plusargs")
seed=${seed:-1}

start=(--two-state="random:$seed" --two-state-module "$dut")
start_text="$dut from random two-state values"
if [ "$dut" = x ]; then
  start=()
  start_text="every register from x"
fi

mkdir -p "$out_dir"
log=$out_dir/$test_name.log
# shellcheck disable=SC2086
if ! "$poppy" sim -f "$filelist" --top "$top" --seed "$seed" "${start[@]}" $plusargs >"$log" 2>&1; then
  tail -n 20 "$log"
  # First failure of each assertion, which the tail of a long log hides
  if grep -q 'ProcAssertFail' "$log"; then
    echo "sim-poppy: $(grep -c 'ProcAssertFail' "$log") assertion failures, first of each:"
    awk '/ProcAssertFail/ { getline; if (!($4 in seen) && shown++ < 40) { seen[$4] = 1; print "  time " $2 " " $4 } }' "$log"
  fi
  echo "FAIL $test_name (poppy exited non-zero, see $log)"
  exit 1
fi
# The simulator's own summary of repeated warnings can follow the result line
if [ "$(grep -v -e '^\s*$' -e '^poppy: warning: ' "$log" | tail -n 1)" != "TEST PASSED" ]; then
  tail -n 20 "$log"
  echo "FAIL $test_name (last line is not TEST PASSED, see $log)"
  exit 1
fi
echo "PASS $test_name (poppy, $start_text, seed $seed)"
