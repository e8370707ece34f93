#!/usr/bin/env python3
"""Apply each deliberate test bug of dv/formal/faults.txt to a copy of the RTL and rerun its proof."""
import argparse
import json
import os
import re
import signal
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def read_faults():
    faults = []
    for number, line in enumerate((ROOT / "dv/formal/faults.txt").read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.replace("\\|", "|") for field in re.split(r"(?<!\\)\|", line)]
        if len(fields) != 5:
            sys.exit(f"dv/formal/faults.txt:{number}: expected five fields")
        faults.append(fields)
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="fault ids to run, all by default")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    status = 0
    rows = []
    for fault_id, proof, path, old, new in read_faults():
        if args.ids and fault_id not in args.ids:
            continue
        work = ROOT / "build/formal/faults" / fault_id
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        shutil.copytree(ROOT / "dv/formal", work / "dv/formal")
        target = work / path
        text = target.read_text()
        if text.count(old) != 1:
            rows.append((fault_id, proof, "line not found once"))
            status = 1
            continue
        target.write_text(text.replace(old, new))

        began = time.monotonic()
        # The proof runs in a session of its own, so that a time-out also
        # stops the solvers that sby started
        run = subprocess.Popen(["sby", "-f", "-d", f"run_{proof}", f"dv/formal/{proof}.sby"],
                               cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True,
                               env={"TMPDIR": "/tmp", "PATH": "/usr/local/bin:/usr/bin:/bin"})
        try:
            log = run.communicate(timeout=args.timeout)[0]
        except subprocess.TimeoutExpired:
            os.killpg(run.pid, signal.SIGKILL)
            run.communicate()
            log = "DONE (TIMEOUT"
        seconds = time.monotonic() - began
        (work / f"{proof}.log").write_text(log)
        done = re.findall(r"DONE \((\w+)", log)
        result = done[-1] if done else "ERROR"
        failed = sorted(set(re.findall(r"failed assertion \S+\.(\w+)", log)))
        # abc pdr can report a failure whose trace it then cannot write
        if result == "FAIL" or re.search(r"returned FAIL", log):
            frame = re.search(r"Output (\d+) of miter .* asserted in frame (\d+)", log)
            where = "the proof"
            if frame:
                where = f"an assertion in frame {frame.group(2)}"
                names = work / f"run_{proof}/model/design_aiger.ywa"
                if names.exists():
                    asserts = json.loads(names.read_text())["asserts"]
                    where = f"{asserts[int(frame.group(1))][-1].lstrip(chr(92))} in frame {frame.group(2)}"
            outcome = f"caught by {', '.join(failed) or where} in {seconds:.0f} s"
        else:
            outcome = f"not caught ({result})"
            status = 1
        rows.append((fault_id, proof, outcome))
        print(f"{fault_id} {proof}: {outcome}", flush=True)

    return status


if __name__ == "__main__":
    sys.exit(main())
