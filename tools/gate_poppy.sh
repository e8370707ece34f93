#!/usr/bin/env bash
# Routed netlist of one make pnr run in four-state simulation, from X
#
# usage: gate_poppy.sh RUN TESTBENCH_TOP FILE ..
set -euo pipefail

usage="usage: gate_poppy.sh RUN TESTBENCH_TOP FILE .."
run=${1:?$usage}
tb_top=${2:?$usage}
shift 2

cd "$(dirname "$0")/.."
poppy=${POPPY:-poppy}
cells=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/verilog/stdcell
out=build/pnr/$run
netlist=$(ls "$out"/flow/results/asap7/*/base/6_final.v 2>/dev/null | head -n 1)
[ -n "$netlist" ] || { echo "gate-poppy: no routed netlist in $out, run make pnr first" >&2; exit 1; }

# Cell models without their specify blocks; registers start unknown
log=$out/gate_poppy.log
if ! "$poppy" sim -nospecify --top "$tb_top" "$@" "$netlist" \
    "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" >"$log" 2>&1; then
  tail -n 20 "$log"
  echo "FAIL $run gate-level reset (poppy exited non-zero, see $log)"
  exit 1
fi
if [ "$(grep -v '^\s*$' "$log" | tail -n 1)" != "TEST PASSED" ]; then
  tail -n 20 "$log"
  echo "FAIL $run gate-level reset (last line is not TEST PASSED, see $log)"
  exit 1
fi
echo "PASS $run gate-level reset (poppy, routed netlist from X)"
