#!/usr/bin/env python3
"""Apply each mutant of the enabled units to a copy of the tree and run its test."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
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
# Lines that the testbenches print only on their way to failing: Verilator's
# own $error and $fatal lines, and the scoreboards' ERROR and FAIL lines. A
# mutant's run ends at the first of them.
FAILURE_LINE = re.compile(r"^(%Error|%Fatal|ERROR\b|FAIL: )")
# Wall-clock limit of a survivor's equivalence proof
PROOF_TIMEOUT = 3600


def read_rows(table):
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines))


def read_enabled():
    units = []
    for line in ENABLED.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            units.append(line.strip())
    return units


def prepare(row, work):
    """Copy the sources of rtl/ and dv/ to <work>/<id>/ and apply the row there."""
    copy = work / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    # Test inputs stay out of the copy, since its test runs from the tree
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "tests", "ref", "murphi")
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


def judge(row, test, key, base, args):
    """Build the mutant on top of base, the build directory of its test, and
    run the test until its first failure."""
    copy, problem = prepare(row, WORK)
    if problem:
        return "LINE GONE", problem
    (binary, error), seconds = run_tests.build_mutant(key, args, copy, base)
    CPU_SECONDS[row["id"]] = seconds
    reason = more = None
    if not error:
        reason, more = run_tests.run(test, binary, args, log=copy / "run.log",
                                     coverage_file=copy / "coverage.dat", stop=FAILURE_LINE)
        CPU_SECONDS[row["id"]] += more
    # Each copy holds a whole build of its testbench (about 230 MB for the
    # engine's), and kept for every row they filled the disk, so the build
    # goes once its test has run. The logs lie outside it.
    shutil.rmtree(copy / "build", ignore_errors=True)
    if error:
        return "DOES NOT BUILD", error
    if reason is None and row["status"].startswith("proved:"):
        return prove(row, test)
    if reason is None:
        return "SURVIVED", f"{test.name} passed"
    if reason.startswith("time-out"):
        return "TIMED OUT", f"{test.name}: {reason}, which is no kill"
    return "KILLED", f"{test.name}: {reason}"


def prove(row, test):
    """A survivor marked proved counts only when its proof passes again in this run."""
    began = time.monotonic()
    command = [sys.executable, str(ROOT / "dv/mutants/prove_equivalent.py"), row["id"]]
    try:
        run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                             timeout=PROOF_TIMEOUT)
        lines = [line for line in run.stdout.splitlines() if line.startswith(("PASS ", "FAIL "))]
        outcome = lines[0] if lines else f"no verdict line, exit status {run.returncode}"
    except subprocess.TimeoutExpired:
        run = None
        outcome = f"timed out after {PROOF_TIMEOUT} s"
    CPU_SECONDS[row["id"]] += time.monotonic() - began
    if run is not None and run.returncode == 0 and outcome.startswith("PASS "):
        return "PROVED", f"{test.name} passed; {outcome[5:]}"
    return "SURVIVED", f"{test.name} passed and the equivalence proof failed: {outcome}"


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
    order = ["KILLED", "PROVED", "SURVIVED", "WAIVED", "OPEN", "DOES NOT BUILD", "TIMED OUT",
             "LINE GONE", "NO VERDICT"]
    return "mutants: " + ", ".join(f"{counts.get(name, 0)} {name.lower()}" for name in order)


def report(selected, verdicts, closing=True):
    """Print one line a row, and the totals unless the caller prints them; True when a row failed."""
    failed = False
    for row, (verdict, detail) in zip(selected, verdicts):
        verdict, detail = settle(row, verdict, detail)
        failed |= verdict not in ("KILLED", "PROVED", "WAIVED", "OPEN")
        where = f"{row['unit']} {row['file']}:{row['line']}"
        print(f"{verdict} {row['id']} ({where}) {detail}")
    if closing:
        print(totals(selected, verdicts))
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help="comma-separated units (default: dv/mutants/enabled.txt)")
    parser.add_argument("--ids", help="comma-separated row ids to run")
    parser.add_argument("-j", type=int, default=1, dest="jobs", help="processes busy at once")
    parser.add_argument("--build-jobs", type=int, default=min(4, len(os.sched_getaffinity(0))))
    parser.add_argument("--timeout", type=int, default=900, help="CPU seconds per test")
    args = parser.parse_args()

    selected, error = select(TABLE, args.units, args.ids)
    if error:
        print(error)
        return 1
    if not selected:
        print("mutants: no unit is enabled in dv/mutants/enabled.txt, so none ran")
        return 0

    # The test runner builds each mutant's testbench once without it, runs the
    # test there, and builds the mutants on top of that build
    tests = sorted({row["test"] for row in selected})
    command = [sys.executable, str(ROOT / "dv/run_tests.py"), "-j", str(args.jobs),
               "--build-jobs", str(args.build_jobs), "--timeout", str(args.timeout),
               "--filter", "^(" + "|".join(re.escape(test) for test in tests) + ")$",
               "--mutants", "--mutant-ids", ",".join(row["id"] for row in selected)]
    if args.units:
        command += ["--mutant-units", args.units]
    return subprocess.run(command, cwd=ROOT).returncode


if __name__ == "__main__":
    sys.exit(main())
