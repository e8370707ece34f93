#!/usr/bin/env python3
"""Prove a mutant of dv/mutants/mutants.csv equivalent to the RTL with eqy."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.csv"
WORK = ROOT / "build/mutants/equivalence"

# For each unit: the top compared in both designs, the files read for it,
# the modules kept as black boxes, the sizes reduced in both copies, and the
# nets left unmatched. Every other net of the same name in both designs cuts
# the proof into parts. In the verdict unit the unmatched ones are the flags
# that frame a packet through the unit and the tags they capture, whose logic
# is proved as one sequential circuit from reset.
#
# Both verdict copies take 8 events a cycle in groups of 2, 4 recorded events
# and 4 port ranges, so the tree has 4 leaves and 2 levels where the full unit
# has 16 and 4. The framing logic that M025 and M034 change has one stage a
# level whatever the sizes, and with two levels a stage still feeds the next
# stage and the root as at full size.
SETUPS = {
    "verdict": {
        "top": "mgd_verdict_framed",
        "files": ["rtl/mgd_pkg.sv", "rtl/verdict/mgd_verdict_pkg.sv",
                  "rtl/verdict/mgd_verdict_tree.sv", "rtl/verdict/mgd_verdict_unit.sv",
                  "dv/mutants/mgd_verdict_framed.sv"],
        "reduce": [
            ("rtl/mgd_pkg.sv", "EVENTS_PER_LANE = 3 + 3 * SUFFIX_LIST_MAX + STATE_LIST_MAX;",
             "EVENTS_PER_LANE = 2;"),
            ("rtl/mgd_pkg.sv", "RECORD_EVENTS = 16;", "RECORD_EVENTS = 4;"),
            ("rtl/mgd_pkg.sv", "PORT_RANGES = 32;", "PORT_RANGES = 4;"),
            ("rtl/verdict/mgd_verdict_pkg.sv", "GROUP_EVENTS = 8;", "GROUP_EVENTS = 2;"),
        ],
        "unmatched": ["started_q", "unit_rst_n", "in_packet_q", "u_unit.rst_n", "u_unit.scan_first",
                      "u_unit.take_packet", "u_unit.in_first_s*", "u_unit.in_last_s*", "u_unit.tree_first_q", "u_unit.tree_last_q",
                      "u_unit.tree_packet_q", "u_unit.cycle_valid", "u_unit.fold_first",
                      "u_unit.fold_last", "u_unit.u_tree.rst_n", "u_unit.u_tree.leaf_valid",
                      "u_unit.u_tree.depth_valid", "u_unit.u_tree.root_valid",
                      "u_unit.record_next", "u_unit.best_next", "u_unit.occurrences_next",
                      "u_unit.qualifying_next"],
    },
    # One chain lane with lists of 2 state and 2 suffix entries (8 and 4 at
    # full size). Its lookups, list memories, delay lines and chain step are
    # black boxes, the same in both designs, so the proof covers the lane's
    # own logic from their outputs to the lane's outputs. Every loop over a
    # list keeps its compare with the list's count, and the state list's
    # events stay the last of the lane's events.
    "engine": {
        "top": "mgd_chain_lane",
        "files": ["rtl/mgd_pkg.sv", "rtl/common/mgd_ram_1r1w.sv", "rtl/common/mgd_ram_sp.sv",
                  "rtl/engine/mgd_engine_pkg.sv", "rtl/engine/mgd_tribica_epoch_ram.sv",
                  "rtl/engine/mgd_tribica_loader.sv", "rtl/engine/mgd_tribica_lookup.sv",
                  "rtl/engine/mgd_engine_delay.sv", "rtl/engine/mgd_list_memory.sv",
                  "rtl/engine/mgd_chain_step.sv", "rtl/engine/mgd_engine_lookup.sv",
                  "rtl/engine/mgd_chain_lane.sv"],
        "reduce": [
            ("rtl/mgd_pkg.sv", "STATE_LIST_MAX = 8;", "STATE_LIST_MAX = 2;"),
            ("rtl/mgd_pkg.sv", "SUFFIX_LIST_MAX = 4;", "SUFFIX_LIST_MAX = 2;"),
        ],
        "blackbox": ["mgd_tribica_lookup", "mgd_engine_delay", "mgd_list_memory",
                     "mgd_chain_step", "mgd_engine_lookup"],
        # The event registers are arrays read at fixed places, which the two
        # copies list in different orders, so they become plain registers
        "after": ["memory_map", "opt_clean"],
        "unmatched": [],
    },
    # The table manager, which instantiates no other module, with 2 hashed
    # detectors and 4 port ranges (8 and 32 at full size). The epoch state
    # keeps its 2 epochs and 16-bit generations, and the load still walks
    # every kind of segment, so only the seed and port range registers and
    # the list of segments shrink.
    "table": {
        "top": "mgd_table_manager",
        "files": ["rtl/mgd_pkg.sv", "rtl/table/mgd_table_image_pkg.sv",
                  "rtl/table/mgd_table_manager.sv"],
        "reduce": [
            ("rtl/mgd_pkg.sv", "HASHED_DETECTORS = 8;", "HASHED_DETECTORS = 2;"),
            ("rtl/mgd_pkg.sv", "PORT_RANGES = 32;", "PORT_RANGES = 4;"),
        ],
        "unmatched": [],
    },
}


def read_rows():
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutants", nargs="*",
                        help="row ids, of units in " + ", ".join(sorted(SETUPS)))
    parser.add_argument("--proved", action="store_true",
                        help="every row whose status starts with 'proved:'")
    parser.add_argument("-j", type=int, default=1, dest="jobs", help="partitions proved at once")
    parser.add_argument("--resume", action="store_true",
                        help="keep the partitions that an earlier run of the same mutant proved")
    args = parser.parse_args()
    rows = {row["id"]: row for row in read_rows()}
    ids = list(args.mutants)
    if args.proved:
        ids += [key for key, row in rows.items() if row["status"].startswith("proved:")
                and key not in ids]
    if not ids:
        print(f"FAIL no row of {TABLE.relative_to(ROOT)} to prove")
        return 1
    status = 0
    for mutant in ids:
        began = time.monotonic()
        code = prove(mutant, rows.get(mutant), args)
        print(f"  {mutant} took {time.monotonic() - began:.0f} s", flush=True)
        status |= code
    return status


def prove(mutant, row, args):
    """Prove one row, print one verdict line, and return 0 when it is proved."""
    if row is None:
        print(f"FAIL {mutant}: no such row in {TABLE.relative_to(ROOT)}")
        return 1
    if row["unit"] not in SETUPS:
        print(f"FAIL {mutant}: no proof setup for the {row['unit']} unit")
        return 1
    proof = SETUPS[row["unit"]]

    # Both designs are copies of the sources at the reduced sizes, and the
    # gate design has the row applied
    work = WORK / mutant
    if not args.resume:
        shutil.rmtree(work, ignore_errors=True)
    gold = work / "gold"
    gate = work / "gate"
    for base in (gold, gate):
        for name in proof["files"]:
            (base / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(ROOT / name, base / name)
        for name, old, new in proof["reduce"]:
            text = (base / name).read_text()
            if text.count(old) != 1:
                print(f"FAIL {mutant}: {name} does not hold '{old}' exactly once")
                return 1
            (base / name).write_text(text.replace(old, new))
    target = gate / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip("\n") != row["old"]:
        print(f"FAIL {mutant}: {row['file']}:{number} no longer holds the old text")
        return 1
    lines[number - 1] = row["new"] + "\n"
    target.write_text("".join(lines))

    def design(base):
        sources = " ".join(str(base / name) for name in proof["files"])
        boxes = "".join(f" --blackboxed-module {name}" for name in proof.get("blackbox", []))
        return (f"plugin -i slang\nread_slang {sources} --top {proof['top']}{boxes}\n"
                f"prep -top {proof['top']}\n" + "".join(f"{line}\n" for line in proof.get("after", [])))

    config = [f"[gold]\n{design(gold)}", f"[gate]\n{design(gate)}", "[match *]"]
    for net in proof["unmatched"]:
        config += [f"gold-nomatch {net}", f"gate-nomatch {net}"]
    # One partition a matched net. Most are combinational between registers
    # that both designs share and pass a one-step induction. The ones that
    # hold unmatched state go on to pdr, which searches it from reset. A
    # register that the RTL leaves unset is unknown there, and the mutant
    # must agree wherever the RTL's value is known.
    config += ["", "[collect *]", "join *", "", "[strategy simple]", "use sat", "depth 1", "",
               "[strategy pdr]", "use sby", "engine abc pdr", ""]
    config_path = work / f"{mutant}.eqy"
    if args.resume and config_path.exists() and config_path.read_text() != "\n".join(config):
        print(f"FAIL {mutant}: the setup changed since the earlier run, so it cannot be resumed")
        return 1
    config_path.write_text("\n".join(config))
    log = work / "eqy.log"
    mode = "-c" if args.resume and (work / "eqy").exists() else "-f"
    with open(log, "a" if mode == "-c" else "w") as out:
        code = subprocess.run(["eqy", mode, "-j", str(args.jobs), "-d", str(work / "eqy"),
                               str(config_path)], stdout=out, stderr=subprocess.STDOUT,
                              cwd=work).returncode
    text = log.read_text(errors="replace")
    if code == 0 and re.search(r"Successfully proved designs equivalent", text):
        print(f"PASS {mutant}: eqy proved {row['file']}:{row['line']} with the mutant "
              f"equivalent to the RTL at the outputs of {proof['top']}, "
              f"{'at the reduced sizes' if proof['reduce'] else 'at full size'}",
              flush=True)
        return 0
    failed = [line.strip() for line in text.splitlines() if "Failed to prove" in line]
    print(f"FAIL {mutant}: eqy exit status {code}, see {log.relative_to(ROOT)}")
    for line in failed[:10]:
        print(f"  {line}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
