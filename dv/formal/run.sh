#!/usr/bin/env bash
# Run the SymbiYosys proofs of dv/formal, or those named on the command line
set -uo pipefail

cd "$(dirname "$0")/../.."
out_dir=build/formal
limit=${FORMAL_TIMEOUT:-600}
mkdir -p "$out_dir"

# A proof listed in dv/known_failures.txt as formal_NAME fails without failing the run
known=$(awk '$1 ~ /^formal_/ { print $1 }' dv/known_failures.txt 2>/dev/null)

if [ $# -gt 0 ]; then
  names=("$@")
else
  names=()
  for sby in dv/formal/*.sby; do
    names+=("$(basename "$sby" .sby)")
  done
fi

status=0
summary=()
for name in "${names[@]}"; do
  sby_file=dv/formal/$name.sby
  if [ ! -f "$sby_file" ]; then
    echo "FAIL $name: no such proof"
    status=1
    continue
  fi
  began=$SECONDS
  # abc hangs with a long TMPDIR, so it is pinned to /tmp
  TMPDIR=/tmp timeout "$limit" sby -f -d "$out_dir/$name" "$sby_file" >"$out_dir/$name.log" 2>&1
  code=$?
  seconds=$((SECONDS - began))
  result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out_dir/$name.log" | tail -n 1)
  if [ $code -eq 124 ]; then
    result=TIMEOUT
  fi
  result=${result:-ERROR}
  kind=$(sed -n 's/^mode *//p' "$sby_file")
  depth=$(sed -n 's/^depth *//p' "$sby_file")
  engine=$(sed -n '/^\[engines\]/{n;p}' "$sby_file")
  line="$name $result ${seconds}s $kind${depth:+ depth $depth} ($engine)"
  if [ "$result" = PASS ]; then
    echo "$line"
  elif grep -qx "formal_$name" <<<"$known"; then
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
