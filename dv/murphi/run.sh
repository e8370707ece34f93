#!/bin/sh
# Check the flow-tracker Murphi models, then check that each deliberate fault is caught
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../build/murphi}
limit=${MODEL_TIME_LIMIT:-300}
status=0

for tool in rumur cc python3; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: FAIL ($tool not found on PATH)"
    exit 1
  fi
done
mkdir -p "$out"

for model in flow_messages flow_pipeline; do
  log=$out/$model.log
  if ! rumur --threads 2 --output "$out/$model.c" "$here/$model.m" >"$out/$model.rumur.log" 2>&1 \
    || ! cc -O2 -mcx16 -pthread -o "$out/$model" "$out/$model.c"; then
    echo "$model: FAIL (did not build, see $out/$model.rumur.log)"
    status=1
    continue
  fi
  timeout "$limit" "$out/$model" >"$log" 2>&1
  rc=$?
  states=$(grep -E '^[[:space:]]+[0-9]+ states' "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  if [ "$rc" -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "$model: PASS ($states)"
  elif [ "$rc" -eq 124 ]; then
    echo "$model: FAIL (time limit of $limit s)"
    status=1
  else
    echo "$model: FAIL (exit $rc, see $log)"
    grep -A 2 -E 'error trace for the error|violated' "$log" | head -n 3
    status=1
  fi
done

# Deliberate faults, each applied to a copy of a model, must each be caught
if ! python3 "$here/faults.py" "$out/faults" "$limit"; then
  echo "faults: FAIL (a fault was not caught)"
  status=1
fi

exit $status
