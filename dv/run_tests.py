#!/usr/bin/env python3
"""Build and run the simulation tests listed in dv/**/tests.txt."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-DECLFILENAME", "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM",
    # Checkers look back over a whole lookup latency with $past
    "-Wno-TICKCOUNT",
    # Split evaluation functions and keep modules apart, so that the large
    # testbenches compile in minutes rather than tens of minutes
    "--output-split-cfuncs", "400", "-fno-inline",
]
PASS_LINE = "TEST PASSED"


class Test:
    def __init__(self, name, filelist, top, plusargs, origin):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.plusargs = plusargs
        self.origin = origin
        self.seed = 1
        for arg in plusargs:
            match = re.fullmatch(r"\+seed=(\d+)", arg)
            if match:
                self.seed = int(match.group(1))


def fail_setup(message):
    print(f"error: {message}")
    sys.exit(1)


def read_tests():
    tests = []
    seen = {}
    for path in sorted(ROOT.glob("dv/**/tests.txt")):
        for number, line in enumerate(path.read_text().splitlines(), 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            origin = f"{path.relative_to(ROOT)}:{number}"
            if len(words) < 3 or any(not word.startswith("+") for word in words[3:]):
                fail_setup(f"{origin}: expected '<name> <filelist.f> <top> [+plusarg ...]'")
            test = Test(words[0], words[1], words[2], words[3:], origin)
            if test.name in seen:
                fail_setup(f"{origin}: test {test.name} already defined at {seen[test.name]}")
            # Seed 0 asks Verilator for a random seed, which would make the run unrepeatable
            if test.seed == 0:
                fail_setup(f"{origin}: +seed=0 is not a fixed seed")
            seen[test.name] = origin
            tests.append(test)
    return tests


def read_known_failures():
    known = {}
    path = ROOT / "dv/known_failures.txt"
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            fail_setup(f"dv/known_failures.txt:{number}: a known failure needs a reason")
        known[words[0]] = words[1].strip()
    return known


def build_name(filelist, top, coverage):
    name = f"{top}-{Path(filelist).stem}"
    return name + "-coverage" if coverage else name


def build(key, args):
    filelist, top = key
    name = build_name(filelist, top, args.coverage)
    mdir = ROOT / "build/sim" / name
    mdir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, "-f", filelist, "--top-module", top,
               "--Mdir", str(mdir), "--build-jobs", str(args.build_jobs)]
    if args.coverage:
        command.append("--coverage")
    log = mdir / "build.log"
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    binary = mdir / f"V{top}"
    if result.returncode != 0 or not binary.exists():
        return key, None, f"build failed, see {log.relative_to(ROOT)}"
    return key, binary, None


def last_line(text):
    # Verilator closes every run with its own lines starting with "- "
    lines = [line for line in text.splitlines() if line.strip()]
    while lines and lines[-1].startswith("- "):
        lines.pop()
    return lines[-1].strip() if lines else ""


def first_error(text):
    for line in text.splitlines():
        if "%Error" in line or "%Fatal" in line or "Assertion failed" in line:
            return line.strip()[:160]
    return ""


def run(test, binary, args):
    logdir = ROOT / "build/sim/logs"
    logdir.mkdir(parents=True, exist_ok=True)
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}",
               *test.plusargs]
    if args.coverage:
        coverage = ROOT / "build/coverage" / f"{test.name}.dat"
        coverage.parent.mkdir(parents=True, exist_ok=True)
        command.append(f"+verilator+coverage+file+{coverage}")
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=args.timeout)
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        (logdir / f"{test.name}.log").write_text(output)
        return f"time-out after {args.timeout} s"
    output = result.stdout.decode(errors="replace")
    (logdir / f"{test.name}.log").write_text(output)
    if result.returncode != 0:
        detail = first_error(output)
        return f"exit code {result.returncode}" + (f": {detail}" if detail else "")
    if last_line(output) != PASS_LINE:
        return f"last line is not '{PASS_LINE}'"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", help="run only tests whose name matches this regex")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("-j", type=int, default=1, dest="jobs", help="tests run in parallel")
    parser.add_argument("--coverage", action="store_true",
                        help="build with --coverage and write data under build/coverage/")
    parser.add_argument("--build-jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    parser.add_argument("--summary", help="also write the closing line to this file")
    args = parser.parse_args()

    tests = read_tests()
    known = read_known_failures()
    names = {test.name for test in tests}
    for name in known:
        if name not in names:
            print(f"note: dv/known_failures.txt names {name}, which no tests.txt defines")
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    if args.list:
        for test in tests:
            print(f"{test.name} {test.filelist} {test.top} {' '.join(test.plusargs)}".rstrip())
        return 0
    if not tests:
        fail_setup("no test to run")

    keys = list(dict.fromkeys((test.filelist, test.top) for test in tests))
    binaries = {}
    build_errors = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for key, binary, error in pool.map(lambda key: build(key, args), keys):
            binaries[key] = binary
            if error:
                build_errors[key] = error
                print(f"BUILD FAILED {key[1]} ({key[0]}): {error}")

        def job(test):
            key = (test.filelist, test.top)
            if key in build_errors:
                return "build failed"
            return run(test, binaries[key], args)

        reasons = list(pool.map(job, tests))

    passed = failed = expected = 0
    for test, reason in zip(tests, reasons):
        if test.name in known:
            if reason:
                expected += 1
                print(f"XFAIL {test.name} ({known[test.name]})")
            else:
                passed += 1
                print(f"XPASS {test.name}")
        elif reason:
            failed += 1
            print(f"FAIL {test.name} ({reason})")
        else:
            passed += 1
            print(f"PASS {test.name}")

    print(f"known failures: {expected}")
    closing = f"{passed} passed, {failed} failed"
    print(closing)
    if args.summary:
        Path(args.summary).parent.mkdir(parents=True, exist_ok=True)
        Path(args.summary).write_text(closing + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
