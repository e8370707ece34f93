#!/usr/bin/env bash
# One synthesis run against the ASAP7 slow corner, results in build/synth/NAME
#
# usage: synth.sh NAME TOP LIST [LIST ..] [-G PARAM=VALUE ..] [-D MACRO ..] [-T REGISTERS]
#        [-W REGISTERS ..] [-F REGISTERS ..] [-K MODULE ..] [-P PERIOD_PS] [-S OVERLAY ..]
# -S reads constraints after syn/mgd.sdc, as in pnr.sh. syn/mgd_synthesis.sdc
# is read last.
set -euo pipefail

usage="usage: synth.sh NAME TOP LIST [LIST ..] [-G PARAM=VALUE ..] [-D MACRO ..] [-T REGISTERS] [-W REGISTERS ..] [-F REGISTERS ..] [-K MODULE ..] [-P PERIOD_PS] [-S OVERLAY ..]"
name=${1:?$usage}
top=${2:?$usage}
shift 2

cd "$(dirname "$0")/.."
gatesyn=${GATESYN:-gatesyn}
threads=${SYNTH_THREADS:-2}
memory_kb=${SYNTH_MEMORY_KB:-14000000}
platform=${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
out=build/synth/$name

lists=()
params=()
defines=()
kept=()
watched=()
starts=()
overlays=()
period=
focus=
while [ $# -gt 0 ]; do
  case $1 in
    -G) params+=("$2"); shift 2 ;;
    -D) defines+=("$2"); shift 2 ;;
    -T) focus=$2; shift 2 ;;
    -K) kept+=("$2"); shift 2 ;;
    -W) watched+=("$2"); shift 2 ;;
    -F) starts+=("$2"); shift 2 ;;
    -P) period=$2; shift 2 ;;
    -S) overlays+=("$2"); shift 2 ;;
    *) lists+=("$1"); shift ;;
  esac
done

# Slow-corner RVT cells; the first library sets the time unit (ps)
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "synth: missing library $lib" >&2; exit 1; }
done

rm -rf "$out"
mkdir -p "$out"
start=$(date +%s)

# Constraints, the synthesis-only file last. One file, because an overlay
# reads the variables that syn/mgd.sdc sets.
cat syn/mgd.sdc "${overlays[@]}" syn/mgd_synthesis.sdc >"$out/constraints.sdc" \
  || { echo "synth: $name: missing constraints" >&2; exit 1; }

# Source list
# A unit list is read after the package and the common wrappers, as lint
# reads it, and a top-level list names the package itself. The RAM wrappers
# are swapped for their synthesis views in syn/, which put
# arrays over 4,096 bits into macro black boxes.
expand_list() {
  local line
  while IFS= read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [ -z "$line" ] && continue
    case $line in
      -f\ *) expand_list "${line#-f }" ;;
      +define+*) echo "$line" ;;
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

param_flags=()
for param in "${params[@]}"; do
  param_flags+=(-G "$param")
done
box_flags=(--blackbox mgd_macro_sp --blackbox mgd_macro_1r1w --boxes-by-parameters)

# Macro shapes
# A reference run lists every black box with its DEPTH, WIDTH and ports.
if ! "$gatesyn" ref --top "$top" "${box_flags[@]}" "${param_flags[@]}" \
    -f "$out/sources.f" -o "$out/boxes_ref.v" >"$out/boxes.log" 2>&1; then
  tail -n 20 "$out/boxes.log" >&2
  echo "synth: $name: the black-box listing failed, see $out/boxes.log" >&2
  exit 1
fi
rm -f "$out/boxes_ref.v"
[ -f "$out/boxes_ref.v.boxes" ] || : >"$out/boxes_ref.v.boxes"

# Macro timing
# Each shape gets a Liberty cell with the clock-to-output delay, setup, hold
# and pin loads of an ASAP7 fakeram macro, taken from the PDK's own file, and
# an area scaled from it by bit count. A synthesis view of each box module
# picks the cell of its shape.
python3 - "$lib_dir/fakeram7_2048x39.lib" "$out/boxes_ref.v.boxes" "$out" <<'EOF'
import re
import sys

template_path, boxes_path, out = sys.argv[1:4]
template = open(template_path).read()


def block(text, head):
    start = text.index(head)
    depth = 0
    for index in range(text.index("{", start), len(text)):
        depth += {"{": 1, "}": -1}.get(text[index], 0)
        if depth == 0:
            return text[start:index + 1]
    raise ValueError(head)


def first_value(text):
    return float(re.search(r'values\s*\(\s*\\?\s*"([0-9.]+)', text).group(1))


output_block = block(template, "bus(rd_out)")
clock_to_output = first_value(block(output_block, "cell_rise"))
output_slew = re.search(r'rise_transition[^{]*\{[^}]*values\s*\("([^"]*)"', output_block).group(1)
input_block = block(template, "pin(we_in)")
setup = first_value(block(input_block, "setup_rising"))
hold = first_value(block(input_block, "hold_rising"))
input_cap = float(re.search(r"capacitance\s*:\s*([0-9.]+)", input_block).group(1))
clock_cap = float(re.search(r"capacitance\s*:\s*([0-9.]+)", block(template, "pin(clk)")).group(1))
area_per_bit = float(re.search(r"area\s*:\s*([0-9.]+)", template).group(1)) / (2048 * 39)

# Shapes of the boxes, by kind
boxes_text = open(boxes_path).read()
shapes = {}
for box, kind, depth, width in re.findall(
    r"// (\w+): (\w+) #\(\.DEPTH\(32'h([0-9a-f]+)\), \.WIDTH\(32'h([0-9a-f]+)\)\)", boxes_text
):
    body = re.search(rf"module {box}\(.*?\);(.*?)endmodule", boxes_text, re.S).group(1)
    pins = [
        (direction, int(msb) + 1 if msb else 1, pin)
        for direction, msb, pin in re.findall(r"(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body)
    ]
    shapes.setdefault(kind, []).append((int(depth, 16), int(width, 16), pins))
if boxes_text.count("module ") != sum(len(items) for items in shapes.values()):
    sys.exit("synth: a black box of the listing has no DEPTH and WIDTH")

lines = [
    "library(mgd_macros) {",
    "  technology (cmos);",
    "  delay_model : table_lookup;",
    '  time_unit : "1ns";',
    '  voltage_unit : "1V";',
    '  current_unit : "1uA";',
    '  leakage_power_unit : "1uW";',
    "  capacitive_load_unit (1,pf);",
    '  pulling_resistance_unit : "1kohm";',
    "  nom_process : 1;",
    "  nom_temperature : 25.0;",
    "  nom_voltage : 0.7;",
    "  slew_lower_threshold_pct_rise : 20.0;",
    "  slew_upper_threshold_pct_rise : 80.0;",
    "  slew_lower_threshold_pct_fall : 20.0;",
    "  slew_upper_threshold_pct_fall : 80.0;",
    "  input_threshold_pct_rise : 50.0;",
    "  input_threshold_pct_fall : 50.0;",
    "  output_threshold_pct_rise : 50.0;",
    "  output_threshold_pct_fall : 50.0;",
    "  lu_table_template(delay_template) {",
    "    variable_1 : input_net_transition;",
    "    variable_2 : total_output_net_capacitance;",
    '    index_1 ("0.009, 0.227");',
    '    index_2 ("0.005, 0.500");',
    "  }",
    "  lu_table_template(slew_template) {",
    "    variable_1 : total_output_net_capacitance;",
    '    index_1 ("0.005, 0.500");',
    "  }",
    "  lu_table_template(constraint_template) {",
    "    variable_1 : related_pin_transition;",
    "    variable_2 : constrained_pin_transition;",
    '    index_1 ("0.009, 0.227");',
    '    index_2 ("0.009, 0.227");',
    "  }",
]
widths = sorted({width for items in shapes.values() for _, _, pins in items for _, width, _ in pins if width > 1})
for width in widths:
    lines += [
        f"  type (bus{width}) {{",
        "    base_type : array;",
        "    data_type : bit;",
        f"    bit_width : {width};",
        f"    bit_from : {width - 1};",
        "    bit_to : 0;",
        "    downto : true;",
        "  }",
    ]
listing = [
    f"clock_to_output_ps {clock_to_output * 1000:.0f}",
    f"setup_ps {setup * 1000:.0f}",
    f"hold_ps {hold * 1000:.0f}",
]
for kind, items in sorted(shapes.items()):
    for depth, width, pins in items:
        cell = f"{kind}_{depth}x{width}"
        listing.append(f"{cell} {depth * width}")
        lines += [f"  cell({cell}) {{", f"    area : {area_per_bit * depth * width:.3f};", "    interface_timing : true;"]
        for direction, pin_width, pin in pins:
            head = f"bus({pin}) {{\n      bus_type : bus{pin_width};" if pin_width > 1 else f"pin({pin}) {{"
            lines += [f"    {head}", f"      direction : {direction};"]
            if pin == "clk":
                lines += [f"      capacitance : {clock_cap};", "      clock : true;"]
            elif direction == "input":
                lines.append(f"      capacitance : {input_cap};")
                for check, value in (("setup_rising", setup), ("hold_rising", hold)):
                    lines += ["      timing() {", "        related_pin : clk;", f"        timing_type : {check};"]
                    for edge in ("rise_constraint", "fall_constraint"):
                        lines.append(
                            f'        {edge}(constraint_template) {{ index_1 ("0.009, 0.227"); '
                            f'index_2 ("0.009, 0.227"); values ("{value}, {value}", "{value}, {value}"); }}'
                        )
                    lines.append("      }")
            else:
                lines += [
                    "      max_capacitance : 0.500;",
                    "      timing() {",
                    "        related_pin : clk;",
                    "        timing_type : rising_edge;",
                    "        timing_sense : non_unate;",
                ]
                for edge in ("cell_rise", "cell_fall"):
                    lines.append(
                        f'        {edge}(delay_template) {{ index_1 ("0.009, 0.227"); index_2 ("0.005, 0.500"); '
                        f'values ("{clock_to_output}, {clock_to_output}", "{clock_to_output}, {clock_to_output}"); }}'
                    )
                for edge in ("rise_transition", "fall_transition"):
                    lines.append(f'        {edge}(slew_template) {{ index_1 ("0.005, 0.500"); values ("{output_slew}"); }}')
                lines.append("      }")
            lines.append("    }")
        lines.append("  }")
lines.append("}")
open(f"{out}/macros.lib", "w").write("\n".join(lines) + "\n")
open(f"{out}/macros.txt", "w").write("\n".join(listing) + "\n")

# Synthesis view of each box module: its ports, then one cell per shape
for kind, items in shapes.items():
    header = open(f"syn/{kind}.sv").read()
    header = header[: header.rindex("endmodule")]
    ports = re.findall(r"(?:input|output)\s+logic\s+(?:\[[^\]]*\]\s*)?(\w+)", header)
    body = [header.rstrip() + "\n"]
    for depth, width, pins in items:
        cell = f"{kind}_{depth}x{width}"
        connections = ",\n".join(f"        .{port}({port})" for port in ports)
        body.append(
            f"  if (DEPTH == {depth} && WIDTH == {width}) begin : g_{depth}x{width}\n"
            f"    {cell} u_cell (\n{connections}\n    );\n  end\n"
        )
    body.append("endmodule\n")
    open(f"{out}/{kind}.sv", "w").write("\n".join(body))
EOF

# Synthesis reads the views written above in place of the port-only boxes
for kind in mgd_macro_sp mgd_macro_1r1w; do
  if [ -f "$out/$kind.sv" ]; then
    sed -i "s|^syn/$kind\\.sv\$|$out/$kind.sv|" "$out/sources.f"
  fi
done

# Synthesis
{
  printf 'set out %s\nset top %s\nset threads %s\n' "$out" "$top" "$threads"
  printf 'set libs {%s}\n' "${libs[*]}"
  printf 'set params {%s}\n' "${params[*]}"
  printf 'set focus {%s}\n' "$focus"
  printf 'set kept {%s}\n' "${kept[*]}"
  printf 'set watched {%s}\n' "${watched[*]}"
  printf 'set starts {%s}\n' "${starts[*]}"
  printf 'set period {%s}\n' "$period"
  cat <<'EOF'
foreach lib $libs {
  read_liberty $lib
}
if {[file size $out/boxes_ref.v.boxes] > 0} {
  read_liberty $out/macros.lib
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads
set_design_rules -same_polarity

# A kept module is built once for all its instances, with nothing optimized
# across its ports. This bounds the memory of the full top.
if {[llength $kept] > 0} {
  set_keep_hierarchy -ports {*}$kept
}

set read_options [list -top $top]
foreach param $params {
  lappend read_options -parameter $param
}
set sources {}
set list_file [open $out/sources.f]
foreach line [split [read $list_file] "\n"] {
  if {[string match "+define+*" $line]} {
    lappend read_options -define [string range $line 8 end]
  } elseif {$line ne ""} {
    lappend sources $line
  }
}
close $list_file
read_rtl {*}$read_options {*}$sources
read_sdc $out/constraints.sdc

# A forced period replaces the clock of the constraints for the build, with
# port delays of a fifth of it, to find how short a block's clock can be.
# The reports still time against the constraints.
if {$period ne ""} {
  synthesize -profile -period $period
} else {
  synthesize -profile
}
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_cell_usage -flat > $out/cells.txt
if {$focus ne ""} {
  report_checks -path_count 10 -to $focus > $out/focus.txt
}

# Paths from the inputs and to the outputs, against the port budgets
report_checks -path_count 2000 -from [all_inputs -no_clocks] > $out/inputs.txt
report_checks -path_count 2000 -to [all_outputs] > $out/outputs.txt
report_checks -path_count 20 -from [all_inputs -no_clocks] -to [all_outputs] > $out/through.txt

set index 0
foreach pattern $watched {
  report_checks -path_count 5 -to $pattern > $out/watch_$index.txt
  incr index
}
set index 0
foreach pattern $starts {
  report_checks -path_count 5 -from $pattern > $out/from_$index.txt
  incr index
}
write_netlist $out/netlist.v
EOF
} >"$out/synth.tcl"

# The memory limit keeps a large build from starving the other jobs on the
# machine; running out ends the run with an error instead.
status=0
(ulimit -v "$memory_kb" && exec "$gatesyn" --run-record "$out/run.json" "$out/synth.tcl") \
  >"$out/synth.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ $status -ne 0 ]; then
  tail -n 30 "$out/synth.log" >&2
  echo "$name|${params[*]:-default}${kept[*]:+ kept ${kept[*]}}|failed ($status)|||||$seconds|" >"$out/summary.txt"
  echo "synth: $name failed with status $status after ${seconds}s, see $out/synth.log" >&2
  exit 1
fi

# Summary: name|configuration|cells|registers|slack_ps|startpoint|endpoint|
# seconds|macro shapes|ideal-clock slack_ps|ideal-clock slack_ps into -T|memory|
# RAM bits in macros
flow=$(grep -m1 '\[FLOW-040\]' "$out/synth.log" || true)
latest=$(grep -m1 '\[FLOW-046\]' "$out/synth.log" || true)
cells=$(sed -n 's/.*FLOW-040\] \([0-9,]*\) cells.*/\1/p' <<<"$flow")
registers=$(sed -n 's/.* cells, \([0-9,]*\) of them registers.*/\1/p' <<<"$flow")
slack=$(sed -n 's/.*met with \([0-9-]*\) ps to spare.*/\1/p; s/.*missed by \([0-9]*\) ps.*/-\1/p' <<<"$flow")
path_start=$(sed -n 's/.*latest path runs from \([^ ]*\) to \([^ ,;]*\).*/\1/p' <<<"$latest")
path_end=$(sed -n 's/.*latest path runs from \([^ ]*\) to \([^ ,;]*\).*/\2/p' <<<"$latest")
boxes=$(grep -c '^mgd_macro' "$out/macros.txt" || true)
ideal=$(sed -n 's/^worst slack \([-0-9.]*\).*/\1/p' "$out/results.txt")
memory=$(sed -n 's/^peak memory //p' "$out/results.txt")
focus_slack=
if [ -n "$focus" ]; then
  focus_slack=$(sed -n '1s/^Endpoint .*, slack \([-0-9.]*\).*/\1/p' "$out/focus.txt")
  focus_slack=${focus_slack:-?}
fi
# RAM bits: every macro instance of the flat netlist, depth times width
ram_bits=$(awk '$3 ~ /^mgd_macro_[a-z0-9_]*_[0-9]+x[0-9]+$/ {
  n = split($3, part, "_"); split(part[n], shape, "x"); bits += $1 * shape[1] * shape[2]
} END { printf "%d", bits }' "$out/cells.txt")
config="${params[*]:-default}${defines[*]:+ ${defines[*]}}${kept[*]:+ kept ${kept[*]}}${period:+ period $period}"
echo "$name|$config|${cells:-?}|${registers:-?}|${slack:-?}|${path_start:-?}|${path_end:-?}|$seconds|$boxes|${ideal:-?}|$focus_slack|${memory:-?}|${ram_bits:-?}" \
  >"$out/summary.txt"
if [ -z "$cells" ] || [ -z "$slack" ]; then
  echo "synth: $name: could not read the result line, see $out/synth.log" >&2
  echo "$flow" >&2
  exit 1
fi
cat "$out/summary.txt"
