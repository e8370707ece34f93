#!/usr/bin/env python3
# Fakeram-style LEF and Liberty views of the RAM macros of one block
#
# usage: macros.py BOXES TEMPLATE_LEF TEMPLATE_LIB OUT_DIR

import math
import re
import sys

ROW = 0.270
COLUMN = 0.216
TRACK = 0.048
TRACK_OFFSET = 0.012
PIN_WIDTH = 0.024
STRAP_PITCH = 0.768
STRAP_WIDTH = 0.096


def block(text, head):
    start = text.index(head)
    depth = 0
    for index in range(text.index("{", start), len(text)):
        depth += {"{": 1, "}": -1}.get(text[index], 0)
        if depth == 0:
            return text[start : index + 1]
    raise ValueError(head)


def first_value(text):
    return float(re.search(r'values\s*\(\s*\\?\s*"([0-9.]+)', text).group(1))


def read_boxes(path):
    text = open(path).read()
    boxes = []
    for box, kind, depth, width in re.findall(
        r"// (\w+): (\w+) #\(\.DEPTH\(32'h([0-9a-f]+)\), \.WIDTH\(32'h([0-9a-f]+)\)\)", text
    ):
        body = re.search(rf"module {box}\(.*?\);(.*?)endmodule", text, re.S).group(1)
        pins = [
            (direction, int(msb) + 1 if msb else 0, pin)
            for direction, msb, pin in re.findall(r"(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body)
        ]
        boxes.append((box, kind, int(depth, 16), int(width, 16), pins))
    if text.count("module ") != len(boxes):
        sys.exit("macros: a black box of the listing has no DEPTH and WIDTH")
    return boxes


def bits_of(pins):
    names = []
    for _, width, pin in pins:
        names += [f"{pin}[{bit}]" for bit in range(width)] if width else [pin]
    return names


def snap(value, step):
    return math.ceil(value / step - 1e-9) * step


def write_lef(boxes, area_per_bit, path):
    lines = ["VERSION 5.7 ;", 'BUSBITCHARS "[]" ;', ""]
    for box, _, depth, width, pins in boxes:
        names = bits_of(pins)
        directions = {}
        for direction, pin_width, pin in pins:
            for name in bits_of([(direction, pin_width, pin)]):
                directions[name] = direction.upper()

        # Twice as high as wide, and high enough for one
        # pin every four M4 tracks
        area = area_per_bit * depth * width
        height = max(math.sqrt(area * 2), (len(names) + 2) * 4 * TRACK)
        height = snap(height, ROW)
        macro_width = snap(max(area / height, 4 * COLUMN), COLUMN)
        tracks = int((height - TRACK_OFFSET) / TRACK)
        step = max(4, tracks // (len(names) + 1))

        lines += [
            f"MACRO {box}",
            "  CLASS BLOCK ;",
            f"  FOREIGN {box} 0 0 ;",
            "  SYMMETRY X Y R90 ;",
            f"  SIZE {macro_width:.3f} BY {height:.3f} ;",
        ]
        for index, name in enumerate(names):
            center = TRACK_OFFSET + (index + 1) * step * TRACK
            lines += [
                f"  PIN {name}",
                f"    DIRECTION {directions[name]} ;",
                "    USE CLOCK ;" if name == "clk" else "    USE SIGNAL ;",
                "    PORT",
                "      LAYER M4 ;",
                f"        RECT 0.000 {center - PIN_WIDTH / 2:.3f} {PIN_WIDTH:.3f} {center + PIN_WIDTH / 2:.3f} ;",
                "    END",
                f"  END {name}",
            ]
        for net, use, offset in (("VSS", "GROUND", 0.0), ("VDD", "POWER", STRAP_PITCH / 2)):
            lines += [f"  PIN {net}", "    DIRECTION INOUT ;", f"    USE {use} ;", "    PORT", "      LAYER M4 ;"]
            y = offset
            while y + STRAP_WIDTH <= height:
                lines.append(f"        RECT {2 * PIN_WIDTH:.3f} {y:.3f} {macro_width - 2 * PIN_WIDTH:.3f} {y + STRAP_WIDTH:.3f} ;")
                y += STRAP_PITCH
            lines += ["    END", f"  END {net}"]
        lines.append("  OBS")
        for layer in ("M1", "M2", "M3", "M4"):
            lines += [f"    LAYER {layer} ;", f"      RECT 0.000 0.000 {macro_width:.3f} {height:.3f} ;"]
        lines += ["  END", f"END {box}", ""]
    lines.append("END LIBRARY")
    open(path, "w").write("\n".join(lines) + "\n")


def write_lib(boxes, template, area_per_bit, path):
    output_block = block(template, "bus(rd_out)")
    clock_to_output = first_value(block(output_block, "cell_rise"))
    output_slew = re.search(r'rise_transition[^{]*\{[^}]*values\s*\("([^"]*)"', output_block).group(1)
    input_block = block(template, "pin(we_in)")
    setup = first_value(block(input_block, "setup_rising"))
    hold = first_value(block(input_block, "hold_rising"))
    input_cap = float(re.search(r"capacitance\s*:\s*([0-9.]+)", input_block).group(1))
    clock_cap = float(re.search(r"capacitance\s*:\s*([0-9.]+)", block(template, "pin(clk)")).group(1))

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
        "  default_max_transition : 0.320;",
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
    widths = sorted({width for *_, pins in boxes for _, width, _ in pins if width})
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
    for box, _, depth, width, pins in boxes:
        lines += [f"  cell({box}) {{", f"    area : {area_per_bit * depth * width:.3f};", "    interface_timing : true;"]
        lines += ['    pg_pin(VDD) { voltage_name : VDD; pg_type : primary_power; }']
        lines += ['    pg_pin(VSS) { voltage_name : VSS; pg_type : primary_ground; }']
        for direction, pin_width, pin in pins:
            head = f"bus({pin}) {{\n      bus_type : bus{pin_width};" if pin_width else f"pin({pin}) {{"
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
    open(path, "w").write("\n".join(lines) + "\n")


def main():
    boxes_path, template_lef, template_lib, out = sys.argv[1:5]
    boxes = read_boxes(boxes_path)
    size = re.search(r"SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)", open(template_lef).read())
    area_per_bit = float(size.group(1)) * float(size.group(2)) / (2048 * 39)
    write_lef(boxes, area_per_bit, f"{out}/macros.lef")
    write_lib(boxes, open(template_lib).read(), area_per_bit, f"{out}/macros.lib")
    for box, kind, depth, width, _ in boxes:
        print(f"{box} {kind} {depth}x{width}")


if __name__ == "__main__":
    main()
