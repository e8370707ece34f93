#!/usr/bin/env bash
# One top-level test on the synthesized netlist of a make synth run, as
# two-state code in Verilator
#
# usage: gate_top.sh SYNTH_RUN FILE_LIST TESTBENCH_TOP PLUSARG ..
#
# With GATE_TOP_SIM=poppy the netlist runs in Poppy instead, in four states
# with the kit's cell models. GATE_TOP_START=random starts every register and
# macro word at a random value from the seed, and GATE_TOP_START=x leaves them
# all unknown. Results go to build/pnr/top_gate, or build/pnr/top_gate_x for
# a start from x.
set -euo pipefail

usage="usage: gate_top.sh SYNTH_RUN FILE_LIST TESTBENCH_TOP PLUSARG .."
run=${1:?$usage}
file_list=${2:?$usage}
tb_top=${3:?$usage}
shift 3

cd "$(dirname "$0")/.."
# VERILATOR may hold a command of several words, such as "poppy verilate"
read -r -a verilator <<<"${VERILATOR:-verilator}"
jobs=${GATE_TOP_JOBS:-2}
memory_kb=${GATE_TOP_MEMORY_KB:-10000000}
cells=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/verilog/stdcell
simulator=${GATE_TOP_SIM:-verilator}
start_state=${GATE_TOP_START:-random}
synth=build/synth/$run
case $start_state in
  random) out=build/pnr/top_gate ;;
  x) out=build/pnr/top_gate_x ;;
  *) echo "gate-top: GATE_TOP_START must be random or x, not $start_state" >&2; exit 1 ;;
esac
if [ "$start_state" = x ] && [ "$simulator" != poppy ]; then
  echo "FAIL $run top-level run from x (a start from x needs four states, GATE_TOP_SIM=poppy)"
  exit 1
fi
netlist=$synth/netlist.v
[ -f "$netlist" ] || { echo "gate-top: no netlist in $synth, run make synth SYNTH_ONLY=$run first" >&2; exit 1; }
[ -f "$synth/macros.txt" ] || { echo "gate-top: no macro list in $synth" >&2; exit 1; }
rm -rf "$out"
mkdir -p "$out"

seed=1
for arg in "$@"; do
  case $arg in
    +seed=*) seed=${arg#+seed=} ;;
  esac
done

# Models of the macro cells, one per shape: a registered read whose data
# holds until the next read
# An enable or address that is x makes the word it may have written x, or
# every word when the address is unknown, and a read with an unknown enable
# gives x. A plain if would take x as false and hide it.
python3 - "$synth/macros.txt" "$out/macros.v" "$simulator" "$start_state" <<'PYTHON' || exit 1
import re
import sys

listing, models_path, simulator, start_state = sys.argv[1:5]
ports = {
    "sp": ["clk", "ce_in", "we_in", "addr_in", "wd_in", "rd_out"],
    "1r1w": ["clk", "ren_in", "raddr_in", "rdata_out", "wen_in", "waddr_in", "wdata_in"],
}


def spoil(address, depth):
    return [f"      if (!$isunknown({address})) memory[{address}] <= 'x;",
            f"      else for (word = 0; word < {depth}; word = word + 1) memory[word] <= 'x;"]


lines = []
for line in open(listing):
    match = re.match(r"mgd_macro_(sp|1r1w)_(\d+)x(\d+) ", line)
    if not match:
        continue
    kind, depth, width = match.group(1), int(match.group(2)), int(match.group(3))
    address = max(1, (depth - 1).bit_length())
    lines.append(f"module mgd_macro_{kind}_{depth}x{width}({', '.join(ports[kind])});")
    lines.append("  input clk;")
    if kind == "sp":
        lines += ["  input ce_in;", "  input we_in;", f"  input [{address - 1}:0] addr_in;",
                  f"  input [{width - 1}:0] wd_in;", f"  output reg [{width - 1}:0] rd_out;",
                  f"  reg [{width - 1}:0] memory [0:{depth - 1}];", "  integer word;",
                  "  always @(posedge clk)",
                  "    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in))",
                  "      memory[addr_in] <= wd_in;",
                  "    else if (ce_in === 1'b1 && we_in === 1'b0)",
                  "      rd_out <= memory[addr_in];",
                  "    else if (ce_in !== 1'b0) begin",
                  "      if (we_in !== 1'b1) rd_out <= 'x;",
                  "      if (we_in !== 1'b0) begin"]
        lines += ["  " + text for text in spoil("addr_in", depth)]
        lines += ["      end", "    end"]
    else:
        lines += ["  input ren_in;", f"  input [{address - 1}:0] raddr_in;",
                  f"  output reg [{width - 1}:0] rdata_out;", "  input wen_in;",
                  f"  input [{address - 1}:0] waddr_in;", f"  input [{width - 1}:0] wdata_in;",
                  f"  reg [{width - 1}:0] memory [0:{depth - 1}];", "  integer word;",
                  "  always @(posedge clk) begin",
                  "    if (wen_in === 1'b1 && !$isunknown(waddr_in)) memory[waddr_in] <= wdata_in;",
                  "    else if (wen_in !== 1'b0) begin"]
        lines += spoil("waddr_in", depth)
        lines += ["    end",
                  "    if (ren_in === 1'b1) rdata_out <= memory[raddr_in];",
                  "    else if (ren_in !== 1'b0) rdata_out <= 'x;",
                  "  end"]
    # Poppy starts an array at x, so for a random start its words are drawn here
    if simulator == "poppy" and start_state == "random":
        lines += ["  integer bit;", "  initial begin",
                  f"    for (word = 0; word < {depth}; word = word + 1)",
                  f"      for (bit = 0; bit < {width}; bit = bit + 32)",
                  "        memory[word][bit +: 32] = $urandom;",
                  f"    for (bit = 0; bit < {width}; bit = bit + 32)",
                  f"      {'rd_out' if kind == 'sp' else 'rdata_out'}[bit +: 32] = $urandom;",
                  "  end"]
    lines.append("endmodule")
if not lines:
    sys.exit("gate-top: no macro shape in " + listing)
open(models_path, "w").write("\n".join(lines) + "\n")
PYTHON

# Four-state run in Poppy
# The kit's register cells are sequential tables, which start at x, or at
# random values from the seed with -initreg. Every cell keeps its model.
if [ "$simulator" = poppy ]; then
  start_options=()
  start_text="from x"
  if [ "$start_state" = random ]; then
    start_options=(-initreg "random:$seed")
    start_text="from random values"
  fi
  log=$out/gate_top.log
  started=$(date +%s)
  status=0
  /usr/bin/time -f "run peak_kb %M seconds %e" -o "$out/memory.txt" \
    "${POPPY:-poppy}" sim -nospecify "${start_options[@]}" --seed "$seed" \
    --threads "$jobs" --build-threads "$jobs" -f "$file_list" "$netlist" "$out/macros.v" \
    "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" --top "$tb_top" "$@" >"$log" 2>&1 || status=$?
  seconds=$(($(date +%s) - started))
  peak_mb=$(awk '/peak_kb/ { print int($3 / 1024) }' "$out/memory.txt" 2>/dev/null || true)
  last=$(grep -v -e '^\s*$' -e '^poppy: warning: ' "$log" | tail -n 1 || true)
  if [ $status -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
    grep -v 'warning' "$log" | tail -n 20 || true
    echo "FAIL $run $tb_top on the synthesized netlist $start_text (poppy exited $status after ${seconds}s, see $log)"
    exit 1
  fi
  echo "PASS $run $tb_top on the synthesized netlist $start_text (poppy, ${seconds}s, ${peak_mb:-?} MB)"
  exit 0
fi

# Register models
# With the kit's register models, written with sequential primitives, a
# register in Verilator took the previous register's new value on the same
# edge in a two-register trial. The registers the netlist uses get plain
# edge-triggered models instead, and a register cell without one stops the
# run.
used=$(grep -oE '\b(DFF|DHL|DLL|ICG|SDF)[A-Za-z0-9]*_ASAP7_75t_R\b' "$netlist" | sort -u || true)
[ -n "$used" ] || { echo "gate-top: no register cell in $netlist" >&2; exit 1; }
{
  echo '`timescale 1ns/10ps'
  for cell in $used; do
    case $cell in
      DFFHQNx[123]_ASAP7_75t_R)
        printf 'module %s (QN, D, CLK);\n  output reg QN;\n  input D, CLK;\n' "$cell"
        printf '  always @(posedge CLK) QN <= ~D;\nendmodule\n' ;;
      DFFHQx4_ASAP7_75t_R)
        printf 'module %s (Q, D, CLK);\n  output reg Q;\n  input D, CLK;\n' "$cell"
        printf '  always @(posedge CLK) Q <= D;\nendmodule\n' ;;
      DFFASRHQNx1_ASAP7_75t_R)
        # A low SETN wins over a low RESETN, as in the kit's table
        printf 'module %s (QN, D, RESETN, SETN, CLK);\n  output reg QN;\n' "$cell"
        printf '  input D, RESETN, SETN, CLK;\n'
        printf '  always @(posedge CLK or negedge RESETN or negedge SETN)\n'
        printf '    if (!SETN) QN <= 1'"'"'b0;\n    else if (!RESETN) QN <= 1'"'"'b1;\n'
        printf '    else QN <= ~D;\nendmodule\n' ;;
      *)
        echo "gate-top: no register model for $cell" >&2
        exit 1 ;;
    esac
  done
} >"$out/registers.v"
libraries=()
for library in "$cells"/asap7sc7p5t_*_RVT_TT_*.v; do
  case $library in
    *_SEQ_*) ;;
    *) libraries+=("$library") ;;
  esac
done

# Combinational cells as assigns
# Verilator took about 24 kB and 8 ms a cell instance of the kit's models,
# too much for a million cells, so every cell whose function the Liberty
# files give becomes one assign statement per output. Registers, macros and
# kept modules stay instances.
liberty=("${FLOW_HOME}"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_*.lib.gz)
start=$(date +%s)
/usr/bin/time -f "convert peak_kb %M seconds %e" -o "$out/memory.txt" \
  python3 tools/gate_assigns.py "$netlist" "$out/netlist.v" "${liberty[@]}" >"$out/convert.log" 2>&1 || {
  tail -n 20 "$out/convert.log"
  echo "FAIL $run top-level test on the synthesized netlist (conversion failed, see $out/convert.log)"
  exit 1
}
cat "$out/convert.log"
echo "gate-top: converted in $(($(date +%s) - start)) s"

# Build
# Registers and macro contents start at random values from the seed. The
# memory limit keeps the build from starving the other jobs on the machine;
# running out ends it with an error instead.
log=$out/gate_top.log
start=$(date +%s)
status=0
(ulimit -v "$memory_kb" && exec /usr/bin/time -f "build peak_kb %M seconds %e" -a -o "$out/memory.txt" \
  "${verilator[@]}" --binary --timing --x-initial unique --x-assign unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module "$tb_top" --Mdir "$out/obj" --build-jobs "$jobs" \
  --output-split 20000 --output-split-cfuncs 2000 \
  -f "$file_list" "$out/netlist.v" "$out/macros.v" "$out/registers.v" "${libraries[@]}" "$cells/empty.v") \
  >"$out/build.log" 2>&1 || status=$?
build_seconds=$(($(date +%s) - start))
if [ $status -ne 0 ] || [ ! -x "$out/obj/V$tb_top" ]; then
  grep -E '%Error|error:' "$out/build.log" | head -n 20 || true
  echo "FAIL $run top-level test on the synthesized netlist (build failed after ${build_seconds}s, see $out/build.log)"
  exit 1
fi

# Run
start=$(date +%s)
/usr/bin/time -f "run peak_kb %M seconds %e" -a -o "$out/memory.txt" \
  "$out/obj/V$tb_top" +verilator+rand+reset+2 "+verilator+seed+$seed" "$@" >"$log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
last=$(grep -v -e '^\s*$' -e '^- ' "$log" | tail -n 1 || true)
if [ $status -ne 0 ] || [ "$last" != "TEST PASSED" ]; then
  grep -v -e '^- ' "$log" | tail -n 20 || true
  echo "FAIL $run top-level test on the synthesized netlist (exit $status after ${seconds}s, see $log)"
  exit 1
fi
echo "PASS $run top-level test on the synthesized netlist (build ${build_seconds}s, run ${seconds}s)"
