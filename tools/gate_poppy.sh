#!/usr/bin/env bash
# Routed netlist of one make pnr run in four-state simulation, from X
#
# usage: gate_poppy.sh RUN TESTBENCH_TOP FILE ..
#
# GATE_NETLIST and GATE_BOXES name another netlist and its black-box listing,
# such as a netlist of make synth, in place of the run's routed one.
set -euo pipefail

usage="usage: gate_poppy.sh RUN TESTBENCH_TOP FILE .."
run=${1:?$usage}
tb_top=${2:?$usage}
shift 2

cd "$(dirname "$0")/.."
poppy=${POPPY:-poppy}
cells=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7/verilog/stdcell
out=build/pnr/$run
netlist=${GATE_NETLIST:-$(ls "$out"/flow/results/asap7/*/base/6_final.v 2>/dev/null | head -n 1)}
[ -n "$netlist" ] || { echo "gate-poppy: no routed netlist in $out, run make pnr first" >&2; exit 1; }
[ -f "$netlist" ] || { echo "gate-poppy: no netlist $netlist" >&2; exit 1; }
boxes=${GATE_BOXES:-$out/eq/ref.v.boxes}
mkdir -p "$out"

# Models of the RAM macros, which stay black boxes in the netlist: a
# registered read, whose data holds until the next read and starts unknown
models=$out/gate_macros.v
python3 - "$boxes" "$models" <<'EOF' || exit 1
import re
import sys

boxes_path, models_path = sys.argv[1:3]
text = open(boxes_path).read()
lines = []
for box, kind, depth in re.findall(r"// (\w+): (\w+) #\(\.DEPTH\(32'h([0-9a-f]+)\)", text):
    body = re.search(rf"module {box}\((.*?)\);(.*?)endmodule", text, re.S)
    lines.append(f"module {box}({body.group(1)});")
    lines += ["  " + line.strip().replace("output ", "output reg ") for line in body.group(2).strip().splitlines()]
    width = re.search(r"output \[(\d+):0\]", body.group(2)).group(1)
    lines.append(f"  reg [{width}:0] memory [0:{int(depth, 16) - 1}];")
    if kind == "mgd_macro_sp":
        lines += [
            "  always @(posedge clk)",
            "    if (ce_in) begin",
            "      if (we_in) memory[addr_in] <= wd_in;",
            "      else rd_out <= memory[addr_in];",
            "    end",
        ]
    elif kind == "mgd_macro_1r1w":
        lines += [
            "  always @(posedge clk) begin",
            "    if (wen_in) memory[waddr_in] <= wdata_in;",
            "    if (ren_in) rdata_out <= memory[raddr_in];",
            "  end",
        ]
    else:
        sys.exit(f"gate-poppy: no model for {kind}")
    lines.append("endmodule")
if text.count("module ") != sum(line.startswith("module ") for line in lines):
    sys.exit("gate-poppy: a black box of the listing has no DEPTH")
open(models_path, "w").write("\n".join(lines) + "\n")
EOF

# Cell models without their specify blocks; registers start unknown
log=$out/gate_poppy.log
if ! "$poppy" sim -nospecify --top "$tb_top" "$@" "$netlist" "$models" \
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
echo "PASS $run gate-level reset (poppy, $netlist from X)"
