#!/usr/bin/env bash
# Run one test of dv/**/tests.txt under Poppy with a two-state random DUT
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

mkdir -p "$out_dir"
log=$out_dir/$test_name.log
# shellcheck disable=SC2086
if ! "$poppy" sim -f "$filelist" --top "$top" --seed "$seed" \
    --two-state="random:$seed" --two-state-module "$dut" $plusargs >"$log" 2>&1; then
  tail -n 20 "$log"
  echo "FAIL $test_name (poppy exited non-zero, see $log)"
  exit 1
fi
# The simulator's own summary of repeated warnings can follow the result line
if [ "$(grep -v -e '^\s*$' -e '^poppy: warning: ' "$log" | tail -n 1)" != "TEST PASSED" ]; then
  tail -n 20 "$log"
  echo "FAIL $test_name (last line is not TEST PASSED, see $log)"
  exit 1
fi
echo "PASS $test_name (poppy, $dut from random two-state values, seed $seed)"
