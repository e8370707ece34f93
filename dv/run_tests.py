#!/usr/bin/env python3
"""Build and run the simulation tests listed in dv/**/tests.txt."""

import argparse
import concurrent.futures
import filecmp
import hashlib
import importlib.util
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--timing", "--assert", "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-DECLFILENAME", "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM",
    # Checkers look back over a whole lookup latency with $past
    "-Wno-TICKCOUNT",
    # Split evaluation functions and keep modules apart, so that the large
    # testbenches compile in minutes rather than tens of minutes. Modules kept
    # apart also keep their C++ files unchanged under a one-line mutant, so
    # a mutant's build compiles only the joined files that hold those it
    # changes.
    "--output-split-cfuncs", "400", "-fno-inline",
]
# Simulation code at -O2 for the two-slice top: its functional cases then take
# about a tenth less CPU time, far more in all than the longer compile. The
# ten-slice top at -O1 compiles in a tenth less CPU time than at Verilator's
# -Os and runs a tenth faster. The option stays out of the file list, which
# Poppy reads as well.
LIST_FLAGS = {
    "dv/tb/tb_top_small.f": ["-MAKEFLAGS", "OPT_FAST=-O2"],
    "dv/tb/tb_top.f": ["-MAKEFLAGS", "OPT_FAST=-O1"],
}
# The engine testbenches keep thousands of module instances apart, and their
# symbol table constructor came out as 88 files of 400 statements, each
# loading the precompiled header. At 2000 the engine testbench compiled with
# 18 of them in about 30 CPU seconds less, and engine_smoke ran no slower.
for engine_list in ("dv/unit/engine/engine.f", "dv/unit/engine/engine_slice.f",
                    "dv/unit/slice/slice.f"):
    LIST_FLAGS[engine_list] = ["--output-split-cfuncs", "2000"]
# Files of joined C++ a kind (fast and slow) in the build that mutants are
# built on. Every file loads the model's precompiled header of about 100 MB,
# so one file a module, as Verilator writes it with 0, costs the engine
# testbench twice the compile time, and a mutant that changes a header then
# compiles every file again. With 8 a mutant that changes one module compiles
# about an eighth of the model.
MUTANT_BASE_GROUPS = 8
# Line and branch coverage and the checkers' cover properties. Toggle
# coverage stays off: it is not a requirement and slows the runs most. The
# counters keep Verilator from splitting some always blocks, which it then
# reports as circular logic (UNOPTFLAT) in the top level. Such logic is
# evaluated until it settles, so only speed suffers.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "-Wno-UNOPTFLAT"]
# Lists built without coverage in a coverage run. The ten-slice top runs the
# same RTL lines as the two-slice top and is the longest chain of CI, so its
# builds and runs are kept as fast as they can be.
NO_COVERAGE_LISTS = ["dv/tb/tb_top.f"]
COVERAGE_DIR = ROOT / "build/coverage"
# Objects of Verilator's run-time library, kept for the other builds of the
# same run, one file per compile command
RUNTIME_DIR = ROOT / "build/sim/runtime"
PASS_LINE = "TEST PASSED"
# Mutant verdicts that do not fail the run
MUTANT_GOOD = ("KILLED", "PROVED", "WAIVED", "OPEN")
TIMES = ROOT / "dv/run_times.txt"
# Order of work for a build, test or mutant that dv/run_times.txt does not list
DEFAULT_SECONDS = 60
# Part of a build's time that Verilator takes, where dv/run_times.txt gives
# the whole build only
VERILATE_SHARE = 0.1
# Wall-clock limit of a run, as a multiple of its CPU limit. A mutant's test
# under a load of about 35 on 8 cores got one ninth of a core.
WALL_FACTOR = 20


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


def read_tests(lists=None):
    tests = []
    seen = {}
    paths = sorted(ROOT.glob("dv/**/tests.txt")) if lists is None else [ROOT / path for path in lists]
    for path in paths:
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


def measured(filelist, args):
    return args.coverage and filelist not in NO_COVERAGE_LISTS


def build_name(filelist, top, args):
    name = f"{top}-{Path(filelist).stem}"
    return name + "-coverage" if measured(filelist, args) else name


def kill(process):
    """Kill a child that this runner reaps itself with os.wait4. Popen.kill
    polls first and would reap a child that has just exited, and the wait4
    after it would then find no child. The pid stays ours until wait4 reaps
    it, so signalling it directly is safe."""
    try:
        os.kill(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_command(command, log, timeout=None, cpu_limit=None, stop=None, **options):
    """Exit code of a command, or None after a time-out, the CPU seconds of the
    command and every process it waited for, and the output line that stopped
    it early. The output goes to log.

    A command with a CPU limit is stopped by the kernel when it has used that
    many CPU seconds, so that a busy machine does not make a run time out. A
    command with a stop pattern is ended at the first output line that matches.
    """
    if cpu_limit is not None:
        command = ["sh", "-c", f'ulimit -t {int(cpu_limit)} && exec "$@"', "sh", *command]
    stopped = None
    with open(log, "w") as out, open(log, errors="replace") as reader:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, **options)
        deadline = None if timeout is None else time.monotonic() + timeout
        timed_out = False
        pending = ""
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if stop is not None:
                pending += reader.read()
                *lines, pending = pending.split("\n")
                stopped = next((line.strip() for line in lines if stop.match(line)), None)
                if stopped:
                    kill(process)
                    pid, status, usage = os.wait4(process.pid, 0)
                    break
            if deadline is not None and time.monotonic() > deadline:
                kill(process)
                pid, status, usage = os.wait4(process.pid, 0)
                timed_out = True
                break
            time.sleep(0.2)
    # The status is taken here, so the Popen object must not wait again
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    if cpu_limit is not None and process.returncode in (-signal.SIGXCPU, -signal.SIGKILL) \
            and seconds >= cpu_limit - 1 and not stopped:
        timed_out = True
    return (None if timed_out else process.returncode), seconds, stopped


def mutant_base(key, args):
    """True for a build that mutants are built on, whose C++ is joined into
    MUTANT_BASE_GROUPS files a kind."""
    return args.mutant_groups or key in args.mutant_bases


def verilator_command(key, args, mdir, compile_jobs, binary=True):
    filelist, top = key
    mode = ["--binary"] if binary else ["--cc", "--exe", "--main"]
    command = ["verilator", *mode, *VERILATOR_FLAGS, *LIST_FLAGS.get(filelist, []), "-f", filelist,
               "--top-module", top, "--Mdir", str(mdir), "--build-jobs", str(compile_jobs)]
    if measured(filelist, args):
        command += COVERAGE_FLAGS
    # Verilator joins the C++ of all modules into one file per compile job
    # unless told otherwise. A mutant is verilated with the same group count
    # as its base, so make compiles again only the groups that it changes.
    if mutant_base(key, args):
        command += ["--output-groups", str(MUTANT_BASE_GROUPS)]
    return command


def make_command(key, mdir, jobs):
    filelist, top = key
    flags = LIST_FLAGS.get(filelist, [])
    make_flags = [flags[i + 1] for i, flag in enumerate(flags[:-1]) if flag == "-MAKEFLAGS"]
    return ["make", "-C", str(mdir), "-f", f"V{top}.mk", "-j", str(jobs), *make_flags, f"V{top}"]


def lay_over(fresh, mdir):
    """Move Verilator's output from fresh into mdir, keeping the files that
    came out the same with their old times, so that make compiles only the
    files that changed since the build in mdir."""
    mdir.mkdir(parents=True, exist_ok=True)
    for path in fresh.iterdir():
        old = mdir / path.name
        if not (old.exists() and filecmp.cmp(path, old, shallow=False)):
            shutil.copyfile(path, old)
    shutil.rmtree(fresh)


def verilate(key, args, compile_jobs):
    """An error message or None, and the CPU seconds of Verilator."""
    mdir = ROOT / "build/sim" / build_name(*key, args)
    fresh = mdir.with_name(mdir.name + ".verilated")
    shutil.rmtree(fresh, ignore_errors=True)
    fresh.mkdir(parents=True)
    log = mdir.with_name(mdir.name + ".verilate.log")
    command = verilator_command(key, args, fresh, compile_jobs, binary=False)
    code, seconds, _ = run_command(command, log, cwd=ROOT)
    if code != 0:
        return f"build failed, see {log.relative_to(ROOT)}", seconds
    lay_over(fresh, mdir)
    return None, seconds


def runtime_commands(key, mdir):
    """The cached file of each of a build's run-time library objects, named by
    the command that make would compile it with, or nothing when make does
    not tell."""
    try:
        text = (mdir / f"V{key[1]}_classes.mk").read_text()
    except OSError:
        return {}
    objects = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:[ \t]+\S+ \\\n)*)", text, re.M):
        objects += [line.split()[0] + ".o" for line in block.splitlines()]
    dry_run = subprocess.run([*make_command(key, mdir, 1)[:-1], "-n", "-B", *objects],
                             capture_output=True, text=True, cwd=ROOT)
    cached = {}
    for line in dry_run.stdout.splitlines():
        words = line.split()
        if "-o" in words[:-1] and words[words.index("-o") + 1] in objects:
            digest = hashlib.sha256(" ".join(words).encode()).hexdigest()
            cached[words[words.index("-o") + 1]] = RUNTIME_DIR / f"{digest}.o"
    if dry_run.returncode != 0 or len(cached) != len(objects):
        return {}
    return cached


def compile_build(key, args, compile_jobs):
    """The binary or an error message, and the CPU seconds of the compiler.

    The run-time library compiles the same in every build with the same
    flags, so a build takes the objects that an earlier build of the run left
    in RUNTIME_DIR and leaves there those it compiled itself.
    """
    mdir = ROOT / "build/sim" / build_name(*key, args)
    log = mdir / "build.log"
    cached = runtime_commands(key, mdir)
    for name, path in cached.items():
        if path.exists() and not (mdir / name).exists():
            try:
                shutil.copyfile(path, mdir / name)
            except OSError:
                (mdir / name).unlink(missing_ok=True)
    code, seconds, _ = run_command(make_command(key, mdir, compile_jobs), log, cwd=ROOT)
    binary = mdir / f"V{key[1]}"
    if code != 0 or not binary.exists():
        return (None, f"build failed, see {log.relative_to(ROOT)}"), seconds
    for name, path in cached.items():
        if not path.exists() and (mdir / name).exists():
            partial = path.with_name(f"{path.name}.{os.getpid()}.{threading.get_ident()}")
            try:
                shutil.copyfile(mdir / name, partial)
                os.replace(partial, path)
            except OSError:
                partial.unlink(missing_ok=True)
    return (binary, None), seconds


def build_mutant(key, args, copy, base):
    """The binary of a mutant's copy of the tree, or an error message, and the
    CPU seconds it took.

    The copy is verilated on its own, and its C++ files are laid over a copy
    of the base build of the same testbench, so make compiles only the files
    that the mutant changes and links again.
    """
    top = key[1]
    mdir = copy / "build/sim" / base.name
    fresh = copy / "build/sim" / f"{base.name}.verilated"
    shutil.copytree(base, mdir, symlinks=True)
    log = copy / "build.log"
    command = verilator_command(key, args, fresh, 1, binary=False)
    code, seconds, _ = run_command(command, log, cwd=copy)
    if code != 0:
        return (None, f"verilation failed, see {log}"), seconds
    lay_over(fresh, mdir)
    code, more, _ = run_command(make_command(key, mdir, 1), copy / "make.log")
    binary = mdir / f"V{top}"
    if code != 0 or not binary.exists():
        return (None, f"compile failed, see {copy / 'make.log'}"), seconds + more
    return (binary, None), seconds + more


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


def run(test, binary, args, log=None, coverage_file=None, stop=None):
    """Why the test failed, or None, and the CPU seconds of the run."""
    if log is None:
        logdir = ROOT / "build/sim/logs"
        logdir.mkdir(parents=True, exist_ok=True)
        log = logdir / f"{test.name}.log"
    if coverage_file is None and measured(test.filelist, args):
        coverage_file = COVERAGE_DIR / f"{test.name}.dat"
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}",
               *test.plusargs]
    if coverage_file is not None:
        command.append(f"+verilator+coverage+file+{coverage_file}")
    # The wall-clock limit only catches a run that stops using the CPU
    code, seconds, stopped = run_command(command, log, timeout=WALL_FACTOR * args.timeout,
                                         cpu_limit=args.timeout, stop=stop, cwd=ROOT)
    output = log.read_text(errors="replace")
    if stopped:
        return f"stopped at its first failure: {stopped[:160]}", seconds
    if code is None:
        return f"time-out after {seconds:.0f} CPU seconds (limit {args.timeout})", seconds
    if code != 0:
        detail = first_error(output)
        return f"exit code {code}" + (f": {detail}" if detail else ""), seconds
    if last_line(output) != PASS_LINE:
        return f"last line is not '{PASS_LINE}'", seconds
    return None, seconds


def read_times(path=TIMES):
    """Seconds that builds, tests and mutants took in earlier runs."""
    times = {}
    if not path.exists():
        return times
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 3 or words[0].startswith("#"):
            continue
        try:
            times[(words[0], words[1])] = float(words[2])
        except ValueError:
            continue
    return times


def classify(test, reason, known):
    """PASS, XPASS, XFAIL or FAIL, and the text that follows the test name."""
    # A known failure is listed for a failed check, never for a run that could not finish
    if test.name in known and reason and (reason.startswith("build failed")
                                          or reason.startswith("time-out")):
        return "FAIL", f"{test.name} ({reason}, and it is listed as a known failure for another reason)"
    if test.name in known:
        return ("XFAIL", f"{test.name} ({known[test.name]})") if reason else ("XPASS", test.name)
    return ("FAIL", f"{test.name} ({reason})") if reason else ("PASS", test.name)


class Plan:
    """Which build, test or mutant starts next, for a run and for its estimate.

    A build is two jobs. Verilator runs on one core and takes one slot, and
    the compiler then takes up to --build-jobs slots and runs --build-jobs
    processes even when it got fewer slots. A test run and a mutant take one
    slot each. A test, and a mutant built on top of it, wait for their
    build. Of the jobs that may start, the one that leads the longest chain
    of work starts first: a build counts its own time and that of its
    longest test or mutant, a test and a mutant their own time. The times come from
    dv/run_times.txt, so the ten-slice build and the long top-level runs
    start early and the short jobs fill the gaps at the end. A job that the
    file does not list counts a minute, and ties go to the larger build. The
    first build, which leads the longest chain, compiles with one process a
    slot.
    """

    def __init__(self, tests, args, mutant_rows, times):
        self.args = args
        self.times = times
        self.tests = tests
        self.keys = list(dict.fromkeys((test.filelist, test.top) for test in tests))
        self.test_keys = {test.name: (test.filelist, test.top) for test in tests}
        self.cost = {key: build_cost(key[0]) for key in self.keys}
        self.waiting_mutants = {}
        for row in mutant_rows:
            self.waiting_mutants.setdefault(self.test_keys[row["test"]], []).append(row)
        self.priority = {key: (self.build_estimate(key), self.cost[key]) for key in self.keys}
        self.pending_builds = sorted(self.keys, key=lambda key: self.priority[key], reverse=True)
        self.first_build = self.pending_builds[0] if self.pending_builds else None
        self.ready_compiles = []
        self.ready_tests = []
        self.ready_mutants = []
        self.slots = max(1, args.jobs)
        self.build_slots = min(self.slots, max(1, args.build_jobs))
        self.free = self.slots
        # Generators still running, each with the file lists whose tests wait for it
        self.generating = {}

    def test_estimate(self, test):
        if ("test", test.name) in self.times:
            return self.times[("test", test.name)]
        same = [self.times[("test", other.name)] for other in self.tests
                if self.test_keys[other.name] == self.test_keys[test.name]
                and ("test", other.name) in self.times]
        return max(same, default=DEFAULT_SECONDS)

    def mutant_estimate(self, row):
        return self.times.get(("mutant", row["id"]), DEFAULT_SECONDS)

    def build_seconds(self, key, kind="build"):
        """Seconds of a whole build, or of its verilate or compile job."""
        name = build_name(key[0], key[1], self.args)

        def look(kind):
            # A coverage build takes about as long as the plain one
            return self.times.get((kind, name), self.times.get((kind, name.removesuffix("-coverage"))))

        whole = look("build") or DEFAULT_SECONDS
        if kind == "build":
            return whole
        part = look(kind)
        if part is None:
            part = VERILATE_SHARE * whole if kind == "verilate" else (1 - VERILATE_SHARE) * whole
        return part

    def build_estimate(self, key):
        after = [self.test_estimate(test) for test in self.tests if self.test_keys[test.name] == key]
        after += [self.mutant_estimate(row) for row in self.waiting_mutants.get(key, [])]
        return self.build_seconds(key) + max(after, default=0)

    def busy(self):
        return bool(self.pending_builds or self.ready_compiles or self.ready_tests
                    or self.ready_mutants or self.waiting_mutants)

    def compile_jobs(self, key):
        return max(self.args.build_jobs, self.slots) if key == self.first_build else self.args.build_jobs

    def start(self):
        """Jobs to start now, as (kind, item, slots used, compile jobs)."""
        jobs = [(self.priority[key], "verilate", key) for key in self.pending_builds]
        jobs += [(self.priority[key], "compile", key) for key in self.ready_compiles]
        jobs += [((self.test_estimate(test), self.cost[self.test_keys[test.name]]), "test", test)
                 for test in self.ready_tests if not self.waits(test)]
        jobs += [((self.mutant_estimate(row), 0), "mutant", row) for row in self.ready_mutants]
        started = []
        for _, kind, item in sorted(jobs, key=lambda job: job[0], reverse=True):
            if self.free < 1:
                break
            compile_jobs = 1
            used = 1
            if kind == "verilate":
                self.pending_builds.remove(item)
                compile_jobs = self.compile_jobs(item)
            elif kind == "compile":
                self.ready_compiles.remove(item)
                compile_jobs = self.compile_jobs(item)
                used = min(self.build_slots, self.free)
            elif kind == "test":
                self.ready_tests.remove(item)
            else:
                self.ready_mutants.remove(item)
            self.free -= used
            started.append((kind, item, used, compile_jobs))
        return started

    def waits(self, test):
        return any(lists is None or test.filelist in lists for lists in self.generating.values())

    def verilated(self, key, ok):
        if ok:
            self.ready_compiles.append(key)
        return self.built(key, ok) if not ok else ([], [])

    def built(self, key, ok):
        """The tests and mutant rows of a finished build, which start now if it built."""
        mine = [test for test in self.tests if self.test_keys[test.name] == key]
        rows = self.waiting_mutants.pop(key, [])
        if ok:
            self.ready_tests += mine
            self.ready_mutants += rows
        return mine, rows


def generators(args, tests):
    """The generator scripts to run, each with the file lists whose tests read
    its output, or None where every test does. A script given as
    SCRIPT=LIST,LIST runs only when a test of one of those lists runs."""
    chosen = []
    lists_in_use = {test.filelist for test in tests}
    for entry in args.generate or []:
        script, _, lists = entry.partition("=")
        lists = set(lists.split(",")) if lists else None
        if lists is None or lists & lists_in_use:
            chosen.append((script, lists))
    return chosen


def schedule(tests, args, mutant_rows=(), judge=None, known=None):
    """Build and run with at most args.jobs processes busy, as Plan orders it."""
    plan = Plan(tests, args, mutant_rows, read_times(args.times))
    shutil.rmtree(RUNTIME_DIR, ignore_errors=True)
    RUNTIME_DIR.mkdir(parents=True)
    binaries = {}
    begun_build = {}
    cpu_build = {}
    results = {}
    verdicts = {}
    running = {}
    timings = []
    start = time.monotonic()

    def stamp():
        return f"{time.monotonic() - start:7.1f}s"

    failed_scripts = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=plan.slots) as pool:
        # Test inputs are written while the first builds run, and no test that reads them
        # starts before they are
        for script, lists in generators(args, tests):
            log = ROOT / "build/sim" / f"{Path(script).stem}.log"
            log.parent.mkdir(parents=True, exist_ok=True)
            future = pool.submit(run_command, [sys.executable, script], log, cwd=ROOT)
            running[future] = ("generate", script, 1, time.monotonic())
            plan.free -= 1
            plan.generating[script] = lists
        while plan.busy() or running:
            for kind, item, used, compile_jobs in plan.start():
                if kind == "verilate":
                    print(f"{stamp()} build {item[1]} ({item[0]})", flush=True)
                    begun_build[item] = time.monotonic()
                    future = pool.submit(verilate, item, args, compile_jobs)
                elif kind == "compile":
                    future = pool.submit(compile_build, item, args, compile_jobs)
                elif kind == "test":
                    future = pool.submit(run, item, binaries[plan.test_keys[item.name]], args)
                else:
                    key = plan.test_keys[item["test"]]
                    future = pool.submit(judge, item, key, binaries[key].parent)
                running[future] = (kind, item, used, time.monotonic())
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item, used, begun = running.pop(future)
                plan.free += used
                seconds = time.monotonic() - begun
                outcome, cpu = future.result()[:2]
                if kind == "generate":
                    timings.append((begun - start, seconds, cpu, kind, Path(item).stem, item))
                    print(f"{stamp()} ran {item} in {seconds:.0f} s", flush=True)
                    if outcome != 0:
                        print(f"GENERATOR FAILED {item}: see build/sim/{Path(item).stem}.log",
                              flush=True)
                        failed_scripts.append(item)
                    del plan.generating[item]
                elif kind in ("verilate", "compile"):
                    name = build_name(item[0], item[1], args)
                    timings.append((begun - start, seconds, cpu, kind, name, f"{item[1]} ({item[0]})"))
                    if kind == "verilate":
                        cpu_build[item] = cpu
                        error = outcome
                        mine, rows = plan.verilated(item, not error)
                    else:
                        binary, error = outcome
                        whole = time.monotonic() - begun_build[item]
                        timings.append((begun_build[item] - start, whole, cpu + cpu_build[item],
                                        "build", name, f"{item[1]} ({item[0]})"))
                        print(f"{stamp()} built {item[1]} ({item[0]}) in {whole:.0f} s"
                              + (f": {error}" if error else ""), flush=True)
                        binaries[item] = binary
                        mine, rows = plan.built(item, not error)
                    if error:
                        print(f"BUILD FAILED {item[1]} ({item[0]}): {error}", flush=True)
                        for test in mine:
                            results[test.name] = "build failed"
                        for row in rows:
                            verdicts[row["id"]] = ("NO VERDICT", f"the build of {row['test']} failed")
                elif kind == "mutant":
                    timings.append((begun - start, seconds, cpu, kind, item["id"], item["id"]))
                    verdicts[item["id"]] = outcome
                    print(f"{stamp()} ran mutant {item['id']} in {seconds:.0f} s: {outcome[0]}"
                          + ("" if outcome[0] in MUTANT_GOOD else f" ({outcome[1]})"), flush=True)
                else:
                    timings.append((begun - start, seconds, cpu, kind, item.name, item.name))
                    results[item.name] = outcome
                    word, text = classify(item, outcome, known or {})
                    if word == "FAIL":
                        print(f"{stamp()} FAIL {text} after {seconds:.0f} s", flush=True)
                    else:
                        print(f"{stamp()} ran {item.name} in {seconds:.0f} s"
                              + (" (known failure)" if word == "XFAIL" else ""), flush=True)
    write_timing(timings, time.monotonic() - start, args)
    return ([results[test.name] for test in tests], [verdicts[row["id"]] for row in mutant_rows],
            failed_scripts)


def estimate(tests, args, mutant_rows=()):
    """Wall-clock seconds of a run as Plan would order it with the times of
    dv/run_times.txt, and the chain of jobs that ends last."""
    plan = Plan(tests, args, mutant_rows, read_times(args.times))
    now = 0.0
    events = []
    chain = {}
    totals = {}

    def finish(seconds, kind, item, used, label, after):
        index = len(chain)
        events.append((now + seconds, index, kind, item, used))
        chain[index] = after + [(round(now), label, round(seconds))]
        totals[kind] = totals.get(kind, 0.0) + seconds

    for script, lists in generators(args, tests):
        stem = Path(script).stem
        finish(plan.times.get(("generate", stem), DEFAULT_SECONDS), "generate", script, 1, stem, [])
        plan.free -= 1
        plan.generating[script] = lists
    origin = {}
    last = []
    while plan.busy() or events:
        for kind, item, used, _ in plan.start():
            if kind == "verilate":
                finish(plan.build_seconds(item, kind), kind, item, used,
                       f"verilate {item[1]} ({item[0]})", [])
            elif kind == "compile":
                finish(plan.build_seconds(item, kind), kind, item, used,
                       f"compile {item[1]} ({item[0]})", origin[item])
            elif kind == "test":
                before = origin[plan.test_keys[item.name]]
                finish(plan.test_estimate(item), kind, item, used, f"test {item.name}", before)
            else:
                before = origin[plan.test_keys[item["test"]]]
                finish(plan.mutant_estimate(item), kind, item, used, f"mutant {item['id']}", before)
        if not events:
            break
        events.sort(key=lambda event: event[:2])
        now, index, kind, item, used = events.pop(0)
        plan.free += used
        last = chain[index]
        if kind == "generate":
            del plan.generating[item]
        elif kind == "verilate":
            origin[item] = chain[index]
            plan.verilated(item, True)
        elif kind == "compile":
            origin[item] = chain[index]
            plan.built(item, True)
    return now, last, totals


def load_average():
    try:
        return " ".join(Path("/proc/loadavg").read_text().split()[:3])
    except OSError:
        return "unknown"


def write_timing(timings, total, args):
    """Every build, test and mutant with its start, wall and CPU seconds, longest first."""
    path = ROOT / "build/sim/timing.txt"
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = [f"# -j {args.jobs} --build-jobs {args.build_jobs}, {len(os.sched_getaffinity(0))} cores, "
             f"load average {args.load_at_start} at the start and {load_average()} at the end",
             f"# {total:.0f} s in all",
             "# start_s wall_s cpu_s kind name"]
    for begun, seconds, cpu, kind, _, label in sorted(timings, key=lambda entry: -entry[1]):
        lines.append(f"{begun:7.0f} {seconds:7.0f} {cpu:7.0f} {kind} {label}")
    for index, name in ((1, "wall"), (2, "CPU")):
        busy = {}
        for entry in timings:
            busy[entry[3]] = busy.get(entry[3], 0.0) + entry[index]
        lines.append(f"# {name} seconds summed by kind: "
                     + ", ".join(f"{kind} {seconds:.0f}" for kind, seconds in sorted(busy.items())))
    path.write_text("\n".join(lines) + "\n")
    if args.save_times:
        save_times(Path(args.save_times), timings, args)


def save_times(path, timings, args):
    """Write the seconds of this run's jobs into the table at path, keeping
    the lines of the jobs that did not run, each with the run it came from."""
    entries = {}
    if path.exists():
        source = ""
        for line in path.read_text().splitlines():
            words = line.split()
            if line.startswith("# run:"):
                source = line
            elif len(words) == 3 and not line.startswith("#"):
                entries[(words[0], words[1])] = (words[2], source)
    source = (f"# run: {args.jobs} jobs, {args.build_jobs} build jobs, {len(os.sched_getaffinity(0))} cores, "
              f"load average {args.load_at_start} at the start, "
              f"{'coverage' if args.coverage else 'no coverage'}")
    for _, seconds, _, kind, name, _ in timings:
        entries[(kind, name)] = (f"{seconds:.0f}", source)
    table = ["# Wall-clock seconds that each build, test and mutant took, written by",
             "# dv/run_tests.py --save-times, which replaces the lines of the jobs it ran",
             "# and keeps the others. The runner reads them to start the longest chains",
             "# of work first, and --estimate to foresee a whole run. Each line follows",
             "# the description of the run that measured it."]
    previous = None
    for (kind, name), (seconds, origin) in sorted(entries.items(), key=lambda item: (item[1][1], item[0])):
        if origin != previous:
            table.append(origin or "# run: not recorded")
            previous = origin
        table.append(f"{kind} {name} {seconds}")
    path.write_text("\n".join(table) + "\n")


def times_from_log(log, path, args):
    """Write the job times that a runner's log gives into the table at path."""
    text = Path(log).read_text(errors="replace")
    timings = []
    patterns = [(r"built (\S+) \((\S+)\) in (\d+) s", "build"),
                (r"ran mutant (\S+) in (\d+) s", "mutant"),
                (r"ran (\S+\.py) in (\d+) s", "generate"),
                (r"ran (\S+) in (\d+) s", "test")]
    for line in text.splitlines():
        for pattern, kind in patterns:
            match = re.search(pattern, line)
            if not match:
                continue
            if kind == "build":
                name = build_name(match.group(2), match.group(1), args)
            else:
                name = Path(match.group(1)).stem if kind == "generate" else match.group(1)
            timings.append((0, float(match.groups()[-1]), 0, kind, name, name))
            break
    if not timings:
        fail_setup(f"{log} gives no job times")
    load = re.search(r"load average ([\d.]+ [\d.]+ [\d.]+)", text)
    args.load_at_start = load.group(1) if load else "not recorded"
    save_times(path, timings, args)


def load_mutants(units, ids):
    """The mutant runner and the rows to run, or an error message."""
    spec = importlib.util.spec_from_file_location("mutant_run", ROOT / "dv/mutants/run.py")
    mutant_run = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(mutant_run)
    rows, error = mutant_run.select(mutant_run.TABLE, units, ids)
    return mutant_run, rows, error


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", help="run only tests whose name matches this regex")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("-j", type=int, default=1, dest="jobs",
                        help="processes busy at once, a build counting as --build-jobs")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and write one file a test "
                             "under build/coverage/")
    parser.add_argument("--measured-only", action="store_true",
                        help="with --coverage, leave out the tests whose builds have no coverage")
    parser.add_argument("--build-jobs", type=int, default=min(4, len(os.sched_getaffinity(0))))
    parser.add_argument("--timeout", type=int, default=900, help="CPU seconds per test")
    parser.add_argument("--summary", help="also write the failures and closing lines to this file")
    parser.add_argument("--mutants", action="store_true",
                        help="also run the mutants of dv/mutants/enabled.txt, as dv/mutants/run.py does")
    parser.add_argument("--mutant-ids", help="comma-separated mutant ids to run")
    parser.add_argument("--mutant-units",
                        help="comma-separated units whose mutants run (default: dv/mutants/enabled.txt)")
    parser.add_argument("--mutant-groups", action="store_true",
                        help="join the C++ of every build into as many files as the builds "
                             "that mutants are built on")
    parser.add_argument("--save-times",
                        help="write the seconds of every job into this table, keeping the lines "
                             "of the jobs that did not run")
    parser.add_argument("--times-from-log", metavar="LOG",
                        help="with --save-times, take the job times from the output of an "
                             "earlier run instead of running anything")
    parser.add_argument("--estimate", action="store_true",
                        help="run nothing, and print how long the run would take with the times "
                             "of --times")
    parser.add_argument("--times", type=Path, default=TIMES,
                        help="table of job times that orders the work (default: dv/run_times.txt)")
    parser.add_argument("--tests-file", action="append", metavar="FILE",
                        help="read the tests of this list instead of dv/**/tests.txt")
    parser.add_argument("--generate", action="append", metavar="SCRIPT[=LIST,...]",
                        help="Python script that writes test inputs, run before any test starts, "
                             "or only for and before the tests of the file lists given")
    args = parser.parse_args()
    args.load_at_start = load_average()

    if args.times_from_log:
        if not args.save_times:
            fail_setup("--times-from-log needs --save-times")
        times_from_log(args.times_from_log, Path(args.save_times), args)
        return 0

    tests = read_tests(args.tests_file)
    known = read_known_failures()
    names = {test.name for test in tests}
    for name in known:
        if name not in names and not args.tests_file:
            print(f"note: dv/known_failures.txt names {name}, which no tests.txt defines")
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    if args.measured_only:
        tests = [test for test in tests if measured(test.filelist, args)]
    if args.list:
        for test in tests:
            print(f"{test.name} {test.filelist} {test.top} {' '.join(test.plusargs)}".rstrip())
        return 0
    if not tests:
        fail_setup("no test to run")

    mutant_rows = []
    mutant_failed = False
    judge = None
    args.mutant_bases = set()
    if args.mutants:
        mutant_run, mutant_rows, error = load_mutants(args.mutant_units, args.mutant_ids)
        if error:
            print(error)
            mutant_failed = True
            mutant_rows = []
        elif not mutant_rows:
            print("mutants: no unit is enabled in dv/mutants/enabled.txt, so none ran")
        # A mutant counts only against a test that passes without it, so its
        # test runs too, and its build is the base of the mutant's build
        every_test = {test.name: test for test in read_tests()}
        for row in list(mutant_rows):
            if row["test"] not in every_test:
                print(f"MUTANT NO VERDICT {row['id']}: no tests.txt defines its test {row['test']}")
                mutant_failed = True
                mutant_rows.remove(row)
            elif all(test.name != row["test"] for test in tests):
                tests.append(every_test[row["test"]])
        args.mutant_bases = {(every_test[row["test"]].filelist, every_test[row["test"]].top)
                             for row in mutant_rows}

        def judge(row, key, base):
            test = every_test[row["test"]]
            verdict = mutant_run.settle(row, *mutant_run.judge(row, test, key, base, args))
            return verdict, mutant_run.CPU_SECONDS.get(row["id"], 0.0)

    if args.estimate:
        seconds, chain, totals = estimate(tests, args, mutant_rows)
        print(f"estimate: {seconds:.0f} s ({seconds / 60:.1f} min) with {args.jobs} jobs and "
              f"{args.build_jobs} build jobs, from {args.times}")
        print("job seconds summed by kind: "
              + ", ".join(f"{kind} {value:.0f}" for kind, value in sorted(totals.items())))
        print("chain that ends last (start, job, seconds):")
        for begun, label, length in chain:
            print(f"  {begun:6d} {label} {length}")
        return 0

    if args.coverage:
        shutil.rmtree(COVERAGE_DIR, ignore_errors=True)
        COVERAGE_DIR.mkdir(parents=True)
    reasons, verdicts, failed_scripts = schedule(tests, args, mutant_rows, judge, known)
    # A kill by a test that fails without the mutant is no kill
    passed = {test.name for test, reason in zip(tests, reasons) if reason is None}
    verdicts = [("NO VERDICT", f"{row['test']} does not pass without the mutant")
                if verdict[0] == "KILLED" and row["test"] not in passed else verdict
                for row, verdict in zip(mutant_rows, verdicts)]

    counts = {"PASS": 0, "XPASS": 0, "XFAIL": 0, "FAIL": 0}
    failures = []
    manifest = []
    for test, reason in zip(tests, reasons):
        word, text = classify(test, reason, known)
        counts[word] += 1
        print(f"{word} {text}")
        if word == "FAIL":
            failures.append(f"FAIL {text}")
        if args.coverage:
            state = {"PASS": "passed", "XPASS": "passed", "XFAIL": "known-failure",
                     "FAIL": "failed"}[word]
            manifest.append(f"{test.name} {state if measured(test.filelist, args) else 'not-measured'}")
    for script in failed_scripts:
        failures.append(f"FAIL {script} (exit code not 0, so the tests that read its output are not valid)")
    if args.coverage:
        (COVERAGE_DIR / "tests.txt").write_text("\n".join(manifest) + "\n")

    # Failures and verdicts come last, so that the end of a log shows them
    closing = [f"tests: {counts['PASS'] + counts['XPASS']} passed, {len(failures)} failed, "
               f"{counts['XFAIL']} known failures"]
    if mutant_rows:
        mutant_failed |= mutant_run.report(mutant_rows, verdicts, closing=False)
        failures += [f"MUTANT {verdict} {row['id']} ({row['test']}): {detail}"
                     for row, (verdict, detail) in zip(mutant_rows, verdicts)
                     if verdict not in MUTANT_GOOD]
        closing.append(mutant_run.totals(mutant_rows, verdicts))
    elif mutant_failed:
        failures.append("MUTANT table not usable, see the error above")
    for line in failures + closing:
        print(line)
    if args.summary:
        Path(args.summary).parent.mkdir(parents=True, exist_ok=True)
        Path(args.summary).write_text("\n".join(failures + closing) + "\n")
    return 1 if failures or mutant_failed else 0


if __name__ == "__main__":
    sys.exit(main())
