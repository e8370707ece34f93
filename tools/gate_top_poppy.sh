#!/usr/bin/env bash
# One top-level test on the synthesized netlist of a make synth run, in
# four-state simulation
#
# usage: gate_top_poppy.sh SYNTH_RUN FILE_LIST TESTBENCH_TOP PLUSARG ..
set -euo pipefail

usage="usage: gate_top_poppy.sh SYNTH_RUN FILE_LIST TESTBENCH_TOP PLUSARG .."
run=${1:?$usage}
file_list=${2:?$usage}
tb_top=${3:?$usage}
shift 3

cd "$(dirname "$0")/.."
poppy=${POPPY:-poppy}
cells=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/verilog/stdcell
synth=build/synth/$run
out=build/pnr/top_gate
netlist=$synth/netlist.v
[ -f "$netlist" ] || { echo "gate-top: no netlist in $synth, run make synth SYNTH_ONLY=$run first" >&2; exit 1; }
[ -f "$synth/macros.txt" ] || { echo "gate-top: no macro list in $synth" >&2; exit 1; }
mkdir -p "$out"

# Models of the macro cells, one per shape: a registered read, whose data
# holds until the next read and starts unknown
python3 - "$synth/macros.txt" "$out/macros.v" <<'PYTHON' || exit 1
import re
import sys

listing, models_path = sys.argv[1:3]
ports = {
    "sp": ["clk", "ce_in", "we_in", "addr_in", "wd_in", "rd_out"],
    "1r1w": ["clk", "ren_in", "raddr_in", "rdata_out", "wen_in", "waddr_in", "wdata_in"],
}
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
                  f"  reg [{width - 1}:0] memory [0:{depth - 1}];",
                  "  always @(posedge clk)", "    if (ce_in) begin",
                  "      if (we_in) memory[addr_in] <= wd_in;",
                  "      else rd_out <= memory[addr_in];", "    end"]
    else:
        lines += ["  input ren_in;", f"  input [{address - 1}:0] raddr_in;",
                  f"  output reg [{width - 1}:0] rdata_out;", "  input wen_in;",
                  f"  input [{address - 1}:0] waddr_in;", f"  input [{width - 1}:0] wdata_in;",
                  f"  reg [{width - 1}:0] memory [0:{depth - 1}];",
                  "  always @(posedge clk) begin", "    if (wen_in) memory[waddr_in] <= wdata_in;",
                  "    if (ren_in) rdata_out <= memory[raddr_in];", "  end"]
    lines.append("endmodule")
if not lines:
    sys.exit("gate-top: no macro shape in " + listing)
open(models_path, "w").write("\n".join(lines) + "\n")
PYTHON

# The netlist runs without the cells' specify blocks; registers start unknown
log=$out/gate_top.log
start=$(date +%s)
status=0
/usr/bin/time -f "peak_kb %M" -o "$out/memory.txt" "$poppy" sim -nospecify -f "$file_list" "$netlist" \
  "$out/macros.v" "$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v" --top "$tb_top" "$@" \
  >"$log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ $status -ne 0 ]; then
  grep -v 'warning' "$log" | tail -n 20
  echo "FAIL $run top-level test on the synthesized netlist (poppy exited $status after ${seconds}s, see $log)"
  exit 1
fi
if [ "$(grep -v -e '^\s*$' -e '^poppy: warning: ' "$log" | tail -n 1)" != "TEST PASSED" ]; then
  grep -v 'warning' "$log" | tail -n 20
  echo "FAIL $run top-level test on the synthesized netlist (last line is not TEST PASSED, see $log)"
  exit 1
fi
echo "PASS $run top-level test on the synthesized netlist (poppy, ${seconds}s)"
