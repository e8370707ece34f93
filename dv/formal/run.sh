#!/usr/bin/env bash
# Run the SymbiYosys proofs of dv/formal, or those named on the command line
set -uo pipefail

cd "$(dirname "$0")/../.."
out_dir=build/formal
limit=${FORMAL_TIMEOUT:-600}
cores=$(nproc)
jobs=${FORMAL_JOBS:-$((cores < 4 ? cores : 4))}
mkdir -p "$out_dir"

# A proof listed in dv/known_failures.txt as formal_NAME may fail an assertion
# without failing the run. A time-out or an error still fails it.
known=$(awk '$1 ~ /^formal_/ { print $1 }' dv/known_failures.txt 2>/dev/null)

if [ $# -gt 0 ]; then
  names=("$@")
else
  names=()
  for sby in dv/formal/*.sby; do
    names+=("$(basename "$sby" .sby)")
  done
fi

run_proof() {
  local name=$1
  local sby_file=dv/formal/$name.sby
  local began=$SECONDS
  # A proof may name a longer limit of its own in a line "# time-out: SECONDS"
  local proof_limit
  proof_limit=$(sed -n 's/^# time-out: *\([0-9][0-9]*\)$/\1/p' "$sby_file")
  proof_limit=${proof_limit:-$limit}
  # abc hangs with a long TMPDIR, so it is pinned to /tmp
  TMPDIR=/tmp timeout "$proof_limit" sby -f -d "$out_dir/$name" "$sby_file" >"$out_dir/$name.log" 2>&1
  local code=$?
  local seconds=$((SECONDS - began))
  local result
  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out_dir/$name.log" | tail -n 1)
  if [ $code -eq 124 ]; then
    result=TIMEOUT
  fi
  result=${result:-ERROR}
  local kind depth engine
  kind=$(sed -n 's/^mode *//p' "$sby_file")
  depth=$(sed -n 's/^depth *//p' "$sby_file")
  engine=$(sed -n '/^\[engines\]/{n;p}' "$sby_file")
  echo "$result|$name $result ${seconds}s $kind${depth:+ depth $depth} ($engine)" >"$out_dir/$name.result"
}

status=0
for name in "${names[@]}"; do
  if [ ! -f "dv/formal/$name.sby" ]; then
    echo "FAIL $name: no such proof"
    status=1
  fi
done

# Proofs run side by side, at most FORMAL_JOBS at once
for name in "${names[@]}"; do
  [ -f "dv/formal/$name.sby" ] || continue
  rm -f "$out_dir/$name.result"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_proof "$name" &
done
wait

summary=()
for name in "${names[@]}"; do
  [ -f "dv/formal/$name.sby" ] || continue
  if [ ! -f "$out_dir/$name.result" ]; then
    echo "FAIL $name: no result (see $out_dir/$name.log)"
    status=1
    continue
  fi
  record=$(cat "$out_dir/$name.result")
  result=${record%%|*}
  line=${record#*|}
  if [ "$result" = PASS ]; then
    echo "$line"
  elif [ "$result" = FAIL ] && grep -qx "formal_$name" <<<"$known"; then
    echo "$line, a known failure"
    grep -m 1 'failed assertion\|Assert failed' "$out_dir/$name.log"
  else
    echo "FAIL $line (see $out_dir/$name.log)"
    grep -m 3 'failed assertion\|Assert failed\|ERROR' "$out_dir/$name.log"
    status=1
  fi
  summary+=("$line")
done

printf '%s\n' "${summary[@]}" >"$out_dir/summary.txt"
exit $status
