#!/usr/bin/env python3
"""Build and run the simulation tests listed in dv/**/tests.txt."""

import argparse
import concurrent.futures
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-DECLFILENAME", "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM",
    # Checkers look back over a whole lookup latency with $past
    "-Wno-TICKCOUNT",
    # Split evaluation functions and keep modules apart, so that the large
    # testbenches compile in minutes rather than tens of minutes. Modules kept
    # apart also keep their C++ files unchanged under a one-line mutant, so
    # the compiler cache serves them.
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


def list_sources(filelist, seen=None):
    """Source files of a file list and the lists it includes, and its defines."""
    seen = set() if seen is None else seen
    sources = []
    defines = []
    path = ROOT / filelist
    if path in seen or not path.exists():
        return sources, defines
    seen.add(path)
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            more_sources, more_defines = list_sources(line[3:].strip(), seen)
            sources += more_sources
            defines += more_defines
        elif line.startswith("+define+"):
            defines.append(line)
        elif line and not line.startswith("+"):
            sources.append(line)
    return sources, defines


def build_cost(filelist):
    """Rough size of a build: source bytes, scaled by the slice count it sets."""
    sources, defines = list_sources(filelist)
    size = sum((ROOT / source).stat().st_size for source in sources if (ROOT / source).exists())
    for define in defines:
        match = re.fullmatch(r"\+define\+MGD_SLICES=(\d+)", define)
        if match:
            size *= int(match.group(1))
    return size


def build_name(filelist, top, coverage):
    name = f"{top}-{Path(filelist).stem}"
    return name + "-coverage" if coverage else name


def build(key, args, compile_jobs):
    filelist, top = key
    name = build_name(filelist, top, args.coverage)
    mdir = ROOT / "build/sim" / name
    mdir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *VERILATOR_FLAGS, "-f", filelist, "--top-module", top,
               "--Mdir", str(mdir), "--build-jobs", str(compile_jobs)]
    if args.coverage:
        command.append("--coverage")
    environment = dict(os.environ)
    if "OBJCACHE" not in environment and shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    log = mdir / "build.log"
    with open(log, "w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                env=environment)
    binary = mdir / f"V{top}"
    if result.returncode != 0 or not binary.exists():
        return None, f"build failed, see {log.relative_to(ROOT)}"
    return binary, None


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


def schedule(tests, args, mutant_rows=(), judge=None):
    """Build and run with at most args.jobs processes busy.

    A build takes up to --build-jobs slots and a test run one. Builds go
    first, largest first, each as soon as a slot is free, and its compiler
    runs --build-jobs processes even when it got fewer slots. Each test
    starts once its own binary is built and no build waits, tests of the
    largest builds first, so the long top-level runs overlap the smaller
    builds. The largest build is the longest path of the run. It spends its
    first minutes in Verilator on one core, so it takes one slot, and its
    compiler may then use every slot. A mutant takes one slot once the build
    of its own test is done, which has filled the compiler cache for it, and
    waits behind the tests.
    """
    keys = list(dict.fromkeys((test.filelist, test.top) for test in tests))
    cost = {key: build_cost(key[0]) for key in keys}
    pending_builds = sorted(keys, key=lambda key: -cost[key])
    keys_by_cost = list(pending_builds)
    ready_tests = []
    results = {}
    verdicts = {}
    waiting_mutants = {}
    ready_mutants = []
    test_keys = {test.name: (test.filelist, test.top) for test in tests}
    for row in mutant_rows:
        key = test_keys.get(row["test"])
        if key:
            waiting_mutants.setdefault(key, []).append(row)
        else:
            ready_mutants.append(row)
    slots = max(1, args.jobs)
    build_slots = min(slots, max(1, args.build_jobs))
    free = slots
    running = {}
    timings = []
    start = time.monotonic()

    def stamp():
        return f"{time.monotonic() - start:7.1f}s"

    with concurrent.futures.ThreadPoolExecutor(max_workers=slots) as pool:
        while pending_builds or ready_tests or ready_mutants or running:
            # Builds take priority, since each one unlocks tests
            while pending_builds and free >= 1:
                key = pending_builds.pop(0)
                largest = key == keys_by_cost[0]
                compile_jobs = max(args.build_jobs, slots) if largest else args.build_jobs
                used = 1 if largest else min(build_slots, free)
                free -= used
                print(f"{stamp()} build {key[1]} ({key[0]})", flush=True)
                future = pool.submit(build, key, args, compile_jobs)
                running[future] = ("build", key, used, time.monotonic())
            while ready_tests and free >= 1 and not pending_builds:
                test, binary = ready_tests.pop(0)
                free -= 1
                future = pool.submit(run, test, binary, args)
                running[future] = ("test", test, 1, time.monotonic())
            while ready_mutants and not ready_tests and free >= 1 and not pending_builds:
                row = ready_mutants.pop(0)
                free -= 1
                future = pool.submit(judge, row)
                running[future] = ("mutant", row, 1, time.monotonic())
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, used, begun = running.pop(future)
                free += used
                seconds = time.monotonic() - begun
                label = {"build": lambda: f"{item[1]} ({item[0]})",
                         "mutant": lambda: item["id"]}.get(kind, lambda: item.name)()
                timings.append((begun - start, seconds, kind, label))
                if kind == "build":
                    binary, error = future.result()
                    print(f"{stamp()} built {item[1]} ({item[0]}) in {seconds:.0f} s"
                          + (f": {error}" if error else ""), flush=True)
                    mine = [test for test in tests if (test.filelist, test.top) == item]
                    ready_mutants += waiting_mutants.pop(item, [])
                    if error:
                        print(f"BUILD FAILED {item[1]} ({item[0]}): {error}")
                        for test in mine:
                            results[test.name] = "build failed"
                    else:
                        ready_tests += [(test, binary) for test in mine]
                        ready_tests.sort(key=lambda entry: -cost[(entry[0].filelist, entry[0].top)])
                elif kind == "mutant":
                    verdicts[item["id"]] = future.result()
                    print(f"{stamp()} ran mutant {item['id']} in {seconds:.0f} s", flush=True)
                else:
                    reason = future.result()
                    results[item.name] = reason
                    print(f"{stamp()} ran {item.name} in {seconds:.0f} s", flush=True)
    write_timing(timings, time.monotonic() - start, args)
    return [results[test.name] for test in tests], [verdicts[row["id"]] for row in mutant_rows]


def load_average():
    try:
        return " ".join(Path("/proc/loadavg").read_text().split()[:3])
    except OSError:
        return "unknown"


def write_timing(timings, total, args):
    """Every build, test and mutant with its start and length, longest first."""
    path = ROOT / "build/sim/timing.txt"
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = [f"# -j {args.jobs} --build-jobs {args.build_jobs}, {os.cpu_count()} cores, "
             f"load average {args.load_at_start} at the start and {load_average()} at the end",
             f"# {total:.0f} s in all",
             "# start_s seconds kind name"]
    for begun, seconds, kind, label in sorted(timings, key=lambda entry: -entry[1]):
        lines.append(f"{begun:7.0f} {seconds:7.0f} {kind} {label}")
    busy = {}
    for _, seconds, kind, _ in timings:
        busy[kind] = busy.get(kind, 0.0) + seconds
    lines.append("# wall seconds summed by kind: "
                 + ", ".join(f"{kind} {seconds:.0f}" for kind, seconds in sorted(busy.items())))
    path.write_text("\n".join(lines) + "\n")


def load_mutants(ids):
    """The mutant runner and the rows to run, or an error message."""
    spec = importlib.util.spec_from_file_location("mutant_run", ROOT / "dv/mutants/run.py")
    mutant_run = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mutant_run)
    rows, error = mutant_run.select(mutant_run.TABLE, None, ids)
    return mutant_run, rows, error


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", help="run only tests whose name matches this regex")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("-j", type=int, default=1, dest="jobs",
                        help="processes busy at once, a build counting as --build-jobs")
    parser.add_argument("--coverage", action="store_true",
                        help="build with --coverage and write data under build/coverage/")
    parser.add_argument("--build-jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test")
    parser.add_argument("--summary", help="also write the closing line to this file")
    parser.add_argument("--mutants", action="store_true",
                        help="also run the mutants of dv/mutants/enabled.txt, as dv/mutants/run.py does")
    parser.add_argument("--mutant-ids", help="comma-separated mutant ids to run")
    parser.add_argument("--mutant-build-jobs", type=int, default=1)
    args = parser.parse_args()
    args.load_at_start = load_average()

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

    mutant_rows = []
    mutant_failed = False
    judge = None
    if args.mutants:
        mutant_run, mutant_rows, error = load_mutants(args.mutant_ids)
        if error:
            print(error)
            mutant_failed = True
            mutant_rows = []
        elif not mutant_rows:
            print("mutants: no unit is enabled in dv/mutants/enabled.txt, so none ran")
        mutant_args = argparse.Namespace(work=mutant_run.WORK, timeout=600,
                                         build_jobs=args.mutant_build_jobs)

        def judge(row):
            return mutant_run.judge(row, mutant_args)

    reasons, verdicts = schedule(tests, args, mutant_rows, judge)
    if mutant_rows:
        mutant_failed |= mutant_run.report(mutant_rows, verdicts)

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
    return 1 if failed or mutant_failed else 0


if __name__ == "__main__":
    sys.exit(main())
