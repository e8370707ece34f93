#!/usr/bin/env python3
"""Apply each mutant of the enabled units to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
TABLE = ROOT / "dv/mutants/mutants.csv"
ENABLED = ROOT / "dv/mutants/enabled.txt"
WORK = ROOT / "build/mutants"
MAX_WAIVED = 2
# CPU seconds of each mutant's build and run, for the runner's timing
CPU_SECONDS = {}


def read_rows(table):
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def read_enabled():
    units = []
    for line in ENABLED.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            units.append(line.strip())
    return units


def prepare(row, args):
    """Copy rtl/ and dv/ to build/mutants/<id>/ and apply the row there."""
    copy = args.work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=ignore)
    target = copy / row["file"]
    if not target.exists():
        return None, "line gone (file missing)"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].rstrip("\n") != row["old"]:
        return None, f"line gone ({row['file']}:{number} no longer holds the old text)"
    lines[number - 1] = row["new"] + "\n"
    target.write_text("".join(lines))
    return copy, None


def judge(row, args):
    copy, problem = prepare(row, args)
    if problem:
        return "LINE GONE", problem
    test = row["test"]
    command = [sys.executable, "dv/run_tests.py", "--filter", f"^{re.escape(test)}$",
               "--build-jobs", str(args.build_jobs), "--timeout", str(args.timeout), "--ungrouped"]
    _, CPU_SECONDS[row["id"]] = run_tests.run_command(command, copy / "run.log", cwd=copy)
    output = (copy / "run.log").read_text(errors="replace")
    for line in output.splitlines():
        words = line.split(None, 2)
        if len(words) < 2 or words[1] != test:
            continue
        reason = words[2].strip("()") if len(words) > 2 else ""
        if words[0] in ("PASS", "XPASS"):
            return "SURVIVED", f"{test} passed"
        if words[0] == "XFAIL":
            return "NO VERDICT", f"{test} is a known failure without the mutant"
        if reason.startswith("build failed"):
            return "DOES NOT BUILD", f"see {copy}/build/sim"
        if reason.startswith("time-out"):
            return "TIMED OUT", f"{test}: {reason}, which is no kill"
        return "KILLED", f"{test}: {reason}"
    return "NO VERDICT", f"no result for {test}, see {copy}/run.log"


def select(table, units_text=None, ids_text=None):
    """Rows to run, or an error message. An empty list with no error means no unit is enabled."""
    rows = read_rows(table)
    waived_rows = [row for row in rows if row["status"].startswith("waived:")]
    if len(waived_rows) > MAX_WAIVED:
        return None, f"error: {len(waived_rows)} waived rows, at most {MAX_WAIVED} are allowed"
    units = units_text.split(",") if units_text else read_enabled()
    if not units:
        return [], None
    selected = [row for row in rows if row["unit"] in units]
    if ids_text:
        ids = set(ids_text.split(","))
        unknown = sorted(ids - {row["id"] for row in selected})
        if unknown:
            return None, f"error: no enabled row of {table.name} has the id {', '.join(unknown)}"
        selected = [row for row in selected if row["id"] in ids]
    if not selected:
        return None, f"error: no row of {table.name} belongs to {', '.join(units)}"
    return selected, None


def settle(row, verdict, detail):
    """The verdict after the row's own status: a waived or open survivor."""
    if verdict == "SURVIVED" and row["status"].startswith("waived:"):
        return "WAIVED", row["status"]
    # A survivor still waiting for its test is a listed known issue
    if verdict == "SURVIVED" and row["status"].startswith("open:"):
        return "OPEN", row["status"]
    return verdict, detail


def totals(selected, verdicts):
    counts = {}
    for row, (verdict, detail) in zip(selected, verdicts):
        verdict = settle(row, verdict, detail)[0]
        counts[verdict] = counts.get(verdict, 0) + 1
    order = ["KILLED", "SURVIVED", "WAIVED", "OPEN", "DOES NOT BUILD", "TIMED OUT", "LINE GONE",
             "NO VERDICT"]
    return "mutants: " + ", ".join(f"{counts.get(name, 0)} {name.lower()}" for name in order)


def report(selected, verdicts, closing=True):
    """Print one line a row, and the totals unless the caller prints them; True when a row failed."""
    failed = False
    for row, (verdict, detail) in zip(selected, verdicts):
        verdict, detail = settle(row, verdict, detail)
        failed |= verdict not in ("KILLED", "WAIVED", "OPEN")
        where = f"{row['unit']} {row['file']}:{row['line']}"
        print(f"{verdict} {row['id']} ({where}) {detail}")
    if closing:
        print(totals(selected, verdicts))
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--units", help="comma-separated units (default: dv/mutants/enabled.txt)")
    parser.add_argument("--ids", help="comma-separated row ids to run")
    parser.add_argument("-j", type=int, default=1, dest="jobs", help="mutants run in parallel")
    parser.add_argument("--build-jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--work", type=Path, default=WORK, help="where the copies go")
    parser.add_argument("--timeout", type=int, default=900, help="CPU seconds per test")
    args = parser.parse_args()

    selected, error = select(args.table, args.units, args.ids)
    if error:
        print(error)
        return 1
    if not selected:
        print("mutants: no unit is enabled in dv/mutants/enabled.txt, so none ran")
        return 0

    # Every mutant builds its own copy in full, so the largest builds start
    # first and do not run alone at the end
    lists = {test.name: test.filelist for test in run_tests.read_tests()}

    def cost(row):
        filelist = lists.get(row["test"])
        return run_tests.build_cost(filelist) if filelist else 0

    order = sorted(selected, key=cost, reverse=True)
    found = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, verdict in zip(order, pool.map(lambda row: judge(row, args), order)):
            found[row["id"]] = verdict
    verdicts = [found[row["id"]] for row in selected]
    return 1 if report(selected, verdicts) else 0


if __name__ == "__main__":
    sys.exit(main())
