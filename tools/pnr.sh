#!/usr/bin/env bash
# Synthesis, layout and equivalence check of one block, results in build/pnr/NAME
#
# usage: pnr.sh NAME TOP LIST [LIST ..] [-G PARAM=VALUE ..] [-D MACRO ..] [-U UTILIZATION]
#        [-S OVERLAY]
# -D defines a macro ahead of the package (MGD_CFG_PNR for the make pnr
# sizes), and -S reads constraints after syn/mgd.sdc. PNR_SDC names other
# constraints than both, for a trial. Synthesis also reads
# syn/mgd_synthesis.sdc last, and layout never does.
set -euo pipefail

usage="usage: pnr.sh NAME TOP LIST [LIST ..] [-G PARAM=VALUE ..] [-D MACRO ..] [-U UTILIZATION] [-S OVERLAY]"
name=${1:?$usage}
top=${2:?$usage}
shift 2

cd "$(dirname "$0")/.."
root=$PWD
gatesyn=${GATESYN:-gatesyn}
laypnr=$(command -v "${LAYPNR:-laypnr}") || { echo "pnr: laypnr not found" >&2; exit 1; }
eqcheck=${EQCHECK:-eqcheck}
cores=${PNR_CORES:-2}
flow_home=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}
platform=$flow_home/platforms/asap7
lib_dir=$platform/lib/NLDM
out=$root/build/pnr/$name

lists=()
params=()
defines=()
utilization=
overlay=
while [ $# -gt 0 ]; do
  case $1 in
    -G) params+=("$2"); shift 2 ;;
    -D) defines+=("$2"); shift 2 ;;
    -U) utilization=$2; shift 2 ;;
    -S) overlay=$2; shift 2 ;;
    *) lists+=("$1"); shift ;;
  esac
done

rm -rf "$out"
mkdir -p "$out/eq"
start=$(date +%s)

fail() {
  echo "pnr: $name: $*" >&2
  echo "$name|$top|failed: $*" >"$out/summary.txt"
  exit 1
}

# Peak resident memory of a command and its children, in MB, appended to
# memory.txt
measure() {
  local step=$1
  shift
  local status=0
  /usr/bin/time -f "$step %M" -a -o "$out/memory.txt" "$@" || status=$?
  return $status
}

# Source list, with the RAM wrappers swapped for their synthesis views
expand_list() {
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    case $line in
      -f\ *) expand_list "${line#-f }" ;;
      rtl/common/mgd_ram_sp.sv) echo syn/mgd_macro_sp.sv; echo syn/mgd_ram_sp.sv ;;
      rtl/common/mgd_ram_1r1w.sv) echo syn/mgd_macro_1r1w.sv; echo syn/mgd_ram_1r1w.sv ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}
{
  for define in "${defines[@]}"; do
    echo "+define+$define"
  done
  case ${lists[0]} in
    rtl/mgd_top*.f) ;;
    *) echo rtl/mgd_pkg.sv; expand_list rtl/common/common.f ;;
  esac
  for list in "${lists[@]}"; do
    expand_list "$list"
  done
} >"$out/sources.f"

# Constraints of synthesis and layout
constraints=$out/constraints.sdc
if [ -n "${PNR_SDC:-}" ]; then
  cp "$PNR_SDC" "$constraints"
else
  cat syn/mgd.sdc ${overlay:+"$overlay"} >"$constraints" || fail "missing constraints"
fi
synthesis_constraints=$out/constraints_synthesis.sdc
cat "$constraints" syn/mgd_synthesis.sdc >"$synthesis_constraints" || fail "missing constraints"

param_flags=()
for param in "${params[@]}"; do
  param_flags+=(-G "$param")
done
box_flags=(--blackbox mgd_macro_sp --blackbox mgd_macro_1r1w --boxes-by-parameters)

# Slow-corner RVT cells; the first library sets the time unit (ps)
libs=()
for kind in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
    OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  [ -f "$lib_dir/asap7sc7p5t_$kind" ] || fail "missing library $lib_dir/asap7sc7p5t_$kind"
  libs+=("$lib_dir/asap7sc7p5t_$kind")
done

# Reference for the equivalence check, with the black boxes it finds
measure reference "$gatesyn" ref --top "$top" "${box_flags[@]}" "${param_flags[@]}" \
  --findings "$out/eq/findings.txt" -f "$out/sources.f" -o "$out/eq/ref.v" \
  >"$out/ref.log" 2>&1 || fail "reference failed, see $out/ref.log"
[ -f "$out/eq/ref.v.boxes" ] || : >"$out/eq/ref.v.boxes"

# RAM macro views, one LEF and Liberty cell per box, for layout alone.
# Synthesis and the equivalence check keep the macros as black boxes, since
# a Liberty cell may not take the name of a box. Synthesis then times the
# macro pins by its own guess (outputs at 0.4 of the period, inputs due at
# 0.6), which is slower than the fakeram figures.
macro_lefs=
macro_libs=
if grep -q '^module ' "$out/eq/ref.v.boxes"; then
  mkdir -p "$out/macros"
  python3 pnr/macros.py "$out/eq/ref.v.boxes" "$platform/lef/fakeram7_2048x39.lef" \
    "$lib_dir/fakeram7_2048x39.lib" "$out/macros" >"$out/macros/shapes.txt" \
    || fail "macro views failed"
  macro_lefs=$out/macros/macros.lef
  macro_libs=$out/macros/macros.lib
fi
lib_flags=()
for lib in "${libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

# Synthesis, with the inner stages kept for the equivalence check
synth_start=$(date +%s)
measure synthesis "$gatesyn" --run-record "$out/synth.json" \
  --top "$top" "${lib_flags[@]}" --sdc "$synthesis_constraints" --threads "$cores" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --same-polarity --stages "$out/eq/stages" "${box_flags[@]}" "${param_flags[@]}" \
  -o "$out/eq/netlist.v" -f "$out/sources.f" >"$out/synth.log" 2>&1 \
  || fail "synthesis failed, see $out/synth.log"
synth_seconds=$(($(date +%s) - synth_start))
synth_cells=$(sed -n 's/.*FLOW-040\] \([0-9,]*\) cells.*/\1/p' "$out/synth.log")
[ -n "$synth_cells" ] || fail "no cell count in $out/synth.log"

# Layout under the OpenROAD flow, then the sign-off figures
flow_args=(
  -f "$flow_home/Makefile" DESIGN_CONFIG="$root/pnr/config.mk" WORK_HOME="$out/flow"
  FLOW_HOME="$flow_home" OPENROAD_EXE="$laypnr" NUM_CORES="$cores"
  PNR_BLOCK="$top" PNR_RUN="$name" PNR_NETLIST="$out/eq/netlist.v" PNR_UTILIZATION="$utilization"
  PNR_MACRO_LEFS="$macro_lefs" PNR_MACRO_LIBS="$macro_libs" PNR_SDC="$constraints"
)
layout_start=$(date +%s)
measure layout make "${flow_args[@]}" >"$out/layout.log" 2>&1 \
  || fail "layout failed, see $out/layout.log"
layout_seconds=$(($(date +%s) - layout_start))
measure signoff make "${flow_args[@]}" run RUN_SCRIPT="$root/pnr/signoff.tcl" \
  RUN_LOG_NAME_STEM=signoff >"$out/signoff.log" 2>&1 \
  || fail "sign-off report failed, see $out/signoff.log"

results=$out/flow/results/asap7/$top/base
reports=$out/flow/reports/asap7/$top/base
logs=$out/flow/logs/asap7/$top/base
declare -A figure
for key in setup_WC hold_WC setup_BC hold_BC unrouted_nets cells registers macros die_um die_area_um2; do
  value=$(awk -v key="$key" '$1 == key { print $2 }' "$reports/signoff.txt" 2>/dev/null)
  [[ $value =~ ^-?[0-9][0-9.x]*$ ]] || fail "no $key in $reports/signoff.txt"
  figure[$key]=$value
done
for key in setup_path_WC hold_path_WC setup_path_BC hold_path_BC; do
  value=$(awk -v key="$key" '$1 == key && NF == 3 { print $2 " to " $3 }' "$reports/signoff.txt" 2>/dev/null)
  [ -n "$value" ] || fail "no $key in $reports/signoff.txt"
  figure[$key]=$value
done

# RAM bits of the placed macros, by the shape of each master
grep -q '^macro_masters' "$reports/signoff.txt" || fail "no macro_masters in $reports/signoff.txt"
ram_bits=$(awk '
  FILENAME ~ /shapes.txt$/ { split($3, shape, "x"); bits[$1] = shape[1] * shape[2]; next }
  $1 == "macro_masters" { n = split($2, masters, ","); for (i = 1; i <= n; i++) {
    if (!(masters[i] in bits)) { print "unknown " masters[i]; exit }
    total += bits[masters[i]] } }
  END { printf "%d", total }' ${macro_lefs:+"$out/macros/shapes.txt"} "$reports/signoff.txt")
[[ $ram_bits =~ ^[0-9]+$ ]] || fail "RAM bits: $ram_bits"
drc=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
  "$logs/5_2_route.json") || fail "no DRC count in $logs/5_2_route.json"
[ -f "$reports/5_route_drc.rpt" ] || fail "missing $reports/5_route_drc.rpt"
drc_listed=$(grep -c 'violation type' "$reports/5_route_drc.rpt" || true)
[ "$drc" = "$drc_listed" ] || fail "DRC count $drc and report $drc_listed disagree"

# Equivalence of the routed netlist with the RTL. The checker wants its
# inputs one folder below the folder it runs in.
cp "$results/6_final.v" "$out/eq/routed.v"
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/eq/findings.txt"; then
  golden_x=dont_care
fi
{
  echo "input_paths:"
  echo "  - ['eq/ref.v', 'eq/ref.v.boxes']"
  echo "  - ['eq/routed.v', 'eq/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['eq/stages']"
  echo "report_json: 'eq_report.json'"
  echo "threads: $cores"
  echo "budget_wall_s: ${EQCHECK_SECONDS:-1800}"
} >"$out/eq.yaml"
eq_start=$(date +%s)
eq_status=0
(cd "$out" && measure eqcheck "$eqcheck" --config eq.yaml) >"$out/eq.log" 2>&1 || eq_status=$?
eq_seconds=$(($(date +%s) - eq_start))
verdict=$(sed -n 's/.*Verdict: \([A-Z-]*\) (exit \([0-9]*\)).*/\1/p' "$out/eq.log" | tail -n 1)
[ -n "$verdict" ] || verdict="no verdict (exit $eq_status)"

# Summary: name|top|synthesis cells|layout cells|macros|die (um)|die area
# (um2)|setup WC|hold WC|setup BC|hold BC (ps)|DRC|unrouted nets|equivalence|
# synthesis s|layout s|equivalence s|total s|peak MB|registers|RAM bits|
# worst setup and hold paths at WC and BC
# A step that fails leaves a line of /usr/bin/time's own beside its figure
peak=$(awk 'NF == 2 && $2 ~ /^[0-9]+$/ && $2 + 0 > peak { peak = $2 + 0 } END { printf "%d", peak / 1024 }' "$out/memory.txt")
seconds=$(($(date +%s) - start))
echo "$name|$top|$synth_cells|${figure[cells]}|${figure[macros]}|${figure[die_um]}|${figure[die_area_um2]}|${figure[setup_WC]}|${figure[hold_WC]}|${figure[setup_BC]}|${figure[hold_BC]}|$drc|${figure[unrouted_nets]}|$verdict|$synth_seconds|$layout_seconds|$eq_seconds|$seconds|$peak|${figure[registers]}|$ram_bits|${figure[setup_path_WC]}|${figure[hold_path_WC]}|${figure[setup_path_BC]}|${figure[hold_path_BC]}" \
  >"$out/summary.txt"
cat "$out/summary.txt"

status=0
for key in setup_WC hold_WC setup_BC hold_BC; do
  if awk -v slack="${figure[$key]}" 'BEGIN { exit !(slack < 0) }'; then
    echo "pnr: $name: negative slack $key ${figure[$key]} ps, see $reports/6_finish.rpt" >&2
    status=1
  fi
done
[ "$drc" -eq 0 ] || { echo "pnr: $name: $drc DRC violations, see $reports/5_route_drc.rpt" >&2; status=1; }
[ "${figure[unrouted_nets]}" -eq 0 ] || { echo "pnr: $name: ${figure[unrouted_nets]} unrouted nets" >&2; status=1; }
[ "$eq_status" -eq 0 ] || { echo "pnr: $name: equivalence $verdict, see $out/eq.log" >&2; status=1; }
exit $status
