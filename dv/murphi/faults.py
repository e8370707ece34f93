#!/usr/bin/env python3
# Deliberate faults in copies of the flow-tracker models; each copy must fail
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

# (name, model, [(old text, new text)], message the run must report)
FAULTS = [
    ("miss-without-write-wait", "flow_messages.m",
     [("  if writeback_pending(r) then\n    ways[w].state := WAY_WAIT_WRITE;",
       "  if fresh & writeback_pending(r) then\n    ways[w].state := WAY_WAIT_WRITE;")],
     "older than the last write|never written"),
    ("sweep-without-void", "flow_messages.m",
     [("  if !sweep.void & sweep.data.old & !named_in_stage(sweep.rec) then",
       "  if sweep.data.old & !named_in_stage(sweep.rec) then")],
     "freed the record of a live flow|has its index entry|one index entry per live flow"),
    ("displace-flow-in-flight", "flow_messages.m",
     [("  return ways[w].state = WAY_VALID & ways[w].inflight = 0\n"
       "         & ways[w].joined_count = 0;",
       "  return ways[w].state = WAY_VALID & ways[w].joined_count = 0;")],
     "belongs to the flow of its record|ahead of an earlier packet"),
    ("side-requests-behind-lookups", "flow_messages.m",
     [('  rule "completion"\n    packets[p].state = PKT_SCANNED',
       '  rule "completion"\n    packets[p].state = PKT_SCANNED\n'
       '    & queue_count = 0 & stage_count = 0'),
      ('  rule "release notice"\n    packets[p].state = PKT_RELEASED',
       '  rule "release notice"\n    packets[p].state = PKT_RELEASED\n'
       '    & queue_count = 0 & stage_count = 0')],
     "deadlock|liveness"),
    ("no-install-forwarding", "flow_messages.m",
     [("  return queue_count > 0 & stage_count < STAGES & !install_waiting();",
       "  return queue_count > 0 & stage_count < STAGES;")],
     "live flow not found by its lookup|slot that is taken"),
    ("stash-not-searched", "flow_messages.m",
     [("  for s: slot_t do\n    if index[s].valid & index[s].fingerprint",
       "  for s: row_slot_t do\n    if index[s].valid & index[s].fingerprint")],
     "live flow not found by its lookup"),
    ("swept-record-still-indexed", "flow_messages.m",
     [("          undefine index[s];\n          index[s].valid := false;\n", "")],
     "free pool is referenced"),
    ("sweep-ignores-waiting-lookup", "flow_messages.m",
     [("  if !sweep.void & sweep.data.old & !named_in_stage(sweep.rec) then",
       "  if !sweep.void & sweep.data.old then")],
     "has its index entry|without an index entry"),
    ("stash-leaves-into-promised-slot", "flow_messages.m",
     [("    index[2].valid & !index[s].valid & !slot_promised(s)\n",
       "    index[2].valid & !index[s].valid\n")],
     "slot that is taken"),
    ("false-match-without-order", "flow_messages.m",
     [("  return order_count > 0 & order[0] != p;", "  return false;")],
     "ahead of an earlier packet"),
    ("no-tcp-forwarding", "flow_pipeline.m",
     [("        if lookup_wrote_tcp then lookup_m.tcp := new_tcp; end;\n", "")],
     "stale expected sequence"),
    ("side-port-lost-update", "flow_pipeline.m",
     [("      side_ok: boolean;",
       "      side_ok: boolean; start_inflight: count_t;"),
      ("    stalled := false;\n", "    stalled := false;\n    start_inflight := inflight;\n"),
      ("      inflight := inflight - 1;", "      inflight := start_inflight - 1;")],
     "in-flight count"),
    ("miss-closes-before-replay", "flow_pipeline.m",
     [("    if miss_state = MISS_REPLAY & joined_count = 0\n"
       "       & !(lookup_r.op = LOOKUP & lookup_r.replay)\n"
       "       & !(lookup_m.op = LOOKUP & lookup_m.replay) then",
       "    if miss_state = MISS_REPLAY & joined_count = 0 then")],
     "overtook an earlier lookup"),
    ("side-requests-behind-stalled-lookup", "flow_pipeline.m",
     [("    if side_choice < PACKETS then\n      p := side_choice;",
       "    if side_choice < PACKETS & queue_count = 0 & lookup_r.op != LOOKUP\n"
       "       & lookup_m.op != LOOKUP then\n      p := side_choice;")],
     "deadlock|liveness"),
    ("pipeline-miss-without-write-wait", "flow_pipeline.m",
     [("  if writeback_state != ACCESS_IDLE & writeback_rec = r then",
       "  if false then")],
     "stale expected sequence|stale drop-flow flag|carry read is stale"),
]


def first_error(log):
    lines = log.splitlines()
    for i, line in enumerate(lines):
        if "error trace for the error" in line or "violated" in line:
            for follow in lines[i:i + 4]:
                if follow.strip() and "error trace" not in follow:
                    return follow.strip()
            return line.strip()
    return ""


def main():
    out = sys.argv[1]
    limit = int(sys.argv[2]) if len(sys.argv) > 2 else 300
    os.makedirs(out, exist_ok=True)
    failures = 0
    for name, model, edits, expected in FAULTS:
        with open(os.path.join(HERE, model)) as f:
            text = f.read()
        for old, new in edits:
            if text.count(old) != 1:
                print(f"{name}: FAULT NOT APPLIED (text not found once)")
                failures += 1
                break
            text = text.replace(old, new)
        else:
            source = os.path.join(out, name + ".m")
            with open(source, "w") as f:
                f.write(text)
            binary = os.path.join(out, name)
            subprocess.run(["rumur", "--threads", "2", "--output", binary + ".c", source],
                           check=True, stdout=subprocess.DEVNULL)
            subprocess.run(["cc", "-O2", "-mcx16", "-pthread", "-o", binary, binary + ".c"],
                           check=True)
            try:
                run = subprocess.run([binary], capture_output=True, text=True, timeout=limit)
                log = run.stdout + run.stderr
                code = run.returncode
            except subprocess.TimeoutExpired:
                log, code = "", None
            with open(binary + ".log", "w") as f:
                f.write(log)
            message = first_error(log)
            if code is None:
                print(f"{name}: TIME-OUT after {limit} s, not caught")
                failures += 1
            elif code == 0:
                print(f"{name}: NOT CAUGHT")
                failures += 1
            elif not re.search(expected, message):
                print(f"{name}: caught with an unexpected error: {message}")
                failures += 1
            else:
                print(f"{name}: caught: {message}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
