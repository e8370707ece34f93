#!/usr/bin/env python3
"""Merge the coverage data of a coverage run and check it against the goals."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
DATA = ROOT / "build/coverage"
EXCLUSIONS = ROOT / "dv/coverage_exclusions.txt"
GOAL_PERCENT = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"C '(.*)' (\d+)")
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)")
PROCEDURAL = re.compile(r"^\s*always(_ff|_comb|_latch)?\b", re.M)
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*$|^\s*(c_\w+)\s*:\s*cover\s+property", re.M)


class Failure(Exception):
    pass


def fields(key):
    """The fields of a point's key, which Verilator separates with \\x01 and \\x02."""
    result = {}
    for part in key.split("\x01")[1:]:
        name, separator, value = part.partition("\x02")
        if not separator:
            raise Failure(f"point key field without a value: {part!r}")
        result[name] = value
    for name in ("f", "l", "t", "page"):
        if name not in result:
            raise Failure(f"point key without field {name}: {key!r}")
    return result


def join(point):
    return "".join(f"\x01{name}\x02{value}" for name, value in point.items())


def read_points(path):
    """Every point of a coverage file as (fields, count). Any other line fails."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        raise Failure(f"{path.relative_to(ROOT)}: first line is not '{HEADER}'")
    points = []
    for number, line in enumerate(lines[1:], 2):
        match = POINT.fullmatch(line)
        if not match:
            raise Failure(f"{path.relative_to(ROOT)}:{number}: unparsed line {line[:80]!r}")
        try:
            points.append((fields(match.group(1)), int(match.group(2))))
        except Failure as error:
            raise Failure(f"{path.relative_to(ROOT)}:{number}: {error}") from None
    return points


def read_manifest():
    """Names of the tests whose data count, and the lines about the rest."""
    path = DATA / "tests.txt"
    if not path.exists():
        raise Failure("build/coverage/tests.txt is missing: no coverage run has finished")
    counted, notes, problems = [], [], []
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            raise Failure(f"build/coverage/tests.txt: unparsed line {line!r}")
        name, state = words
        if state == "passed":
            counted.append(name)
        elif state == "failed":
            problems.append(f"test {name} failed, so the coverage run is not complete")
        elif state == "known-failure":
            notes.append(f"{name}: listed as a known failure, its data are not counted")
        elif state == "not-measured":
            notes.append(f"{name}: built without coverage (dv/tb/tb_top.f)")
        else:
            raise Failure(f"build/coverage/tests.txt: unknown state in {line!r}")
    if not counted:
        raise Failure("no passed test in build/coverage/tests.txt")
    return counted, notes, problems


def known_cover_points():
    """Cover points listed in dv/known_failures.txt as cover:<label> <reason>."""
    known = {}
    for line in (ROOT / "dv/known_failures.txt").read_text().splitlines():
        if line.startswith("cover:"):
            words = line.split(maxsplit=1)
            if len(words) != 2:
                raise Failure(f"dv/known_failures.txt: cover point without a reason: {line!r}")
            known[words[0][len("cover:"):]] = words[1]
    return known


def read_exclusions():
    """(file, line) pairs excluded from the line and branch counts, each with its reason."""
    excluded = {}
    if not EXCLUSIONS.exists():
        return excluded
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(None, 1)
        match = re.fullmatch(r"(rtl/\S+):(\d+)", words[0])
        if not match or len(words) < 2:
            raise Failure(f"dv/coverage_exclusions.txt:{number}: expected 'rtl/file.sv:line reason'")
        excluded[(match.group(1), int(match.group(2)))] = words[1]
    return excluded


def listed_cover_points():
    """Labels of the cover properties in the bound checkers, none hit yet."""
    labels = {}
    for path in sorted((ROOT / "dv/checkers").glob("*.sv")):
        for match in COVER_LABEL.finditer(path.read_text()):
            labels[(f"dv/checkers/{path.name}", match.group(1) or match.group(2))] = False
    return labels


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def summary_counts(path):
    """Line and branch counts as the simulator's own coverage tool reports them."""
    output = subprocess.run(["verilator_coverage", "--report", "summary", str(path)],
                            capture_output=True, text=True)
    if output.returncode != 0:
        raise Failure(f"verilator_coverage --report summary failed: {output.stderr.strip()[:200]}")
    counts = {}
    for line in output.stdout.splitlines():
        match = SUMMARY.match(line)
        if match:
            counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(counts) != {"line", "branch"}:
        raise Failure(f"verilator_coverage summary of {path.name} lacks line or branch totals")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    out = DATA / "merged"
    out.mkdir(parents=True, exist_ok=True)
    counted, notes, problems = read_manifest()
    excluded = read_exclusions()

    # Keep the RTL's points and the checkers' cover points. The page and
    # hierarchy fields are set to the module's own name, without the suffix
    # that Verilator gives each parameter set, so that a line run in any
    # instance, parameter set or testbench is one point.
    normalized = []
    for name in counted:
        path = DATA / f"{name}.dat"
        if not path.exists() or path.stat().st_size == 0:
            problems.append(f"test {name} passed but wrote no coverage data ({path.name})")
            continue
        kept = []
        for point, count in read_points(path):
            rtl = point["f"].startswith("rtl/") and point["t"] in ("line", "branch")
            user = point["f"].startswith("dv/checkers/") and point["t"] == "user"
            if not (rtl or user):
                continue
            kind, _, module = point["page"].partition("/")
            module = module.split("__")[0]
            point["page"] = f"{kind}/{module}"
            point["h"] = module
            kept.append(f"C '{join(point)}' {count}")
        target = out / f"{name}.dat"
        target.write_text(HEADER + "\n" + "\n".join(kept) + "\n")
        normalized.append(str(target))
    if problems:
        raise Failure("; ".join(problems))
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *normalized],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise Failure(f"verilator_coverage --write failed: {result.stderr.strip()[:200]}")

    # Split the merged points by unit, leaving out the excluded lines
    points = read_points(merged)
    units = {}
    covers = listed_cover_points()
    unhit = []
    used_exclusions = set()
    for point, count in points:
        if point["t"] == "user":
            key = (point["f"], point.get("o", ""))
            covers[key] = covers.get(key, False) or count > 0
            if count == 0:
                unhit.append(f"{key[1] or 'cover'} ({key[0]}:{point['l']})")
            continue
        where = (point["f"], int(point["l"]))
        if where in excluded:
            used_exclusions.add(where)
            continue
        units.setdefault(unit_of(point["f"]), []).append(f"C '{join(point)}' {count}")
    for where in sorted(set(excluded) - used_exclusions):
        problems.append(f"exclusion {where[0]}:{where[1]} matches no point")
    measured_files = {point["f"] for point, _ in points}
    for path in sorted(ROOT.glob("rtl/**/*.sv")):
        name = str(path.relative_to(ROOT))
        if name not in measured_files and PROCEDURAL.search(path.read_text()):
            problems.append(f"{name} has procedural code but no point in any coverage build")

    # The simulator's coverage tool counts each unit and the total
    rows = []
    totals = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        path = out / f"unit_{unit}.dat"
        path.write_text(HEADER + "\n" + "\n".join(units[unit]) + "\n")
        counts = summary_counts(path)
        for kind in totals:
            totals[kind][0] += counts[kind][0]
            totals[kind][1] += counts[kind][1]
        rows.append((unit, counts["line"], counts["branch"]))
    rows.append(("total", tuple(totals["line"]), tuple(totals["branch"])))
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   capture_output=True, text=True)

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    report = [f"coverage of rtl/ from {len(counted)} passed tests, goal {GOAL_PERCENT:.0f}% "
              "of lines and of branches",
              f"{'unit':<10} {'lines':>18} {'branches':>18}"]
    for unit, lines, branches in rows:
        report.append(f"{unit:<10} {percent(lines):6.1f}% {lines[0]:>5}/{lines[1]:<5} "
                      f"{percent(branches):6.1f}% {branches[0]:>5}/{branches[1]:<5}")
    report.append(f"cover points: {sum(covers.values())} of {len(covers)} hit")
    known = known_cover_points()
    for line in unhit:
        label = line.split(" (", 1)[0]
        if label in known:
            report.append(f"KNOWN cover point {line} never hit: {known[label]}")
        else:
            problems.append(f"cover point {line} never hit")
    for label in sorted(known):
        if not any(line.split(" (", 1)[0] == label for line in unhit):
            report.append(f"note: cover point {label} is listed as a known failure but was hit or is not in the data")
    for (path, label), hit in sorted(covers.items()):
        if not hit and not any(line.startswith(f"{label} ({path}:") for line in unhit):
            problems.append(f"cover point {label} ({path}) is in no coverage build")
    report += [f"excluded: {path}:{line} {reason}" for (path, line), reason in sorted(excluded.items())]
    report += [f"note: {note}" for note in notes]
    total_lines, total_branches = rows[-1][1], rows[-1][2]
    if percent(total_lines) < GOAL_PERCENT:
        problems.append(f"line coverage {percent(total_lines):.1f}% is below {GOAL_PERCENT:.0f}%")
    if percent(total_branches) < GOAL_PERCENT:
        problems.append(f"branch coverage {percent(total_branches):.1f}% is below {GOAL_PERCENT:.0f}%")
    report += [f"FAIL coverage: {problem}" for problem in problems]
    report.append("coverage: " + ("FAILED" if problems else "passed")
                  + f", lines {percent(total_lines):.1f}%, branches {percent(total_branches):.1f}%,"
                  f" cover points {sum(covers.values())}/{len(covers)}")
    (DATA / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)
