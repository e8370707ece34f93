"""End-to-end expected output of the block for a pcap and a signature set.

Writes, per case, which frames leave (with their egress tuser and flow) and which are
dropped (with the reason), the alert records and the counters, as text the top-level
testbench reads. The table image for the signature set can be written as well.
"""

import argparse
import os
import sys
import tempfile
from dataclasses import dataclass, field
from pathlib import Path

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    __package__ = "mgd_ref"  # noqa: A001

from . import config  # noqa: E402
from .compiler import compile_tables, read_signature_file  # noqa: E402
from .flow_model import (DROP_FLOW_FLAG, DROPPED_RANGE, FIRST, IN_ORDER,  # noqa: E402
                         FlowModel)
from .matcher import find_events  # noqa: E402
from .parser_model import (CLASS_NAMES, MAC_ERROR, TCP, UDP, parse)  # noqa: E402
from .traffic import load_case  # noqa: E402
from .verdict import decide, port_group_mask  # noqa: E402

SCRIPT = "dv/ref/mgd_ref/expect.py"
CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"

# Register reset values
CLASS_ACTION_RESET = 0xE0

# Counter indices
RX_FRAMES, TX_FRAMES, MAC_ERROR_DROPS, CLASS_FRAMES, VERDICTS = 0, 4, 8, 12, 21
OVERLOAD_FORWARDS, OVERLOAD_DROPS, NO_TABLE_FORWARDS, NO_TABLE_DROPS = 25, 26, 27, 28
CLASS_DROPS = 29
CARRY_MISMATCH = 30
ALERTS_WRITTEN, ALERTS_DROPPED = 31, 32
TCP_GAPS, TCP_RETRANSMISSIONS, TCP_OVERLAPS, DROPPED_RANGE_DROPS = 34, 35, 36, 37
FLOW_COLLISIONS = 33
DROP_FLOW_DROPS = 38
UNRECORDED = 39
FLOW_LOOKUPS, FLOW_HITS, FLOW_MISSES, FLOW_JOINS = 40, 41, 42, 43
FLOW_NEW, FLOW_TIMEOUTS = 45, 46
FLOW_SWEEP_FREED = 50
FLOW_STALE_RESTART = 61

# Flow records of the make pnr build, which both top-level testbenches use, and the
# entries of the free list that holds records given back by the table sweep
FLOW_RECORDS = 8192
FLOW_FREE_LIST = 128
FLOW_TCP_INIT, FLOW_TCP_IN_ORDER, FLOW_STALE_GEN = 51, 52, 53
STAT_GROUPS = 64

STATUS_SCANNED, STATUS_ALERTED, STATUS_UNSCANNED = 0, 1, 2

# Frames that never reach the flow tracker are each their own flow, numbered apart
NON_FLOW_BASE = 1 << 20
ACTION_PASS, ACTION_ALERT, ACTION_DROP, ACTION_DROP_FLOW = range(4)


@dataclass
class CaseSettings:
    """What the testbench sets up for a case, as far as it changes the outcome.

    scanning is "on", "no_image" (no good image loaded) or "overload" (threshold 0, so
    every TCP and UDP packet finds the buffer past it). epoch_after names the last frame
    scanned under the first image; later frames see the next image generation. A ring of
    ring_entries that is never drained during traffic takes ring_entries / 2 - 1 records.
    cache_counts gives hits, misses and joins where the case fixes them. After frame
    idle_after the time input jumps past FLOW_TIMEOUT, so every flow restarts. After frame
    sweep_after it jumps the same way and the traffic waits for the table sweep, which
    frees every flow. The frames in overload_frames arrive while OVERLOAD_THRESHOLD is 0.
    """

    sigs: str = "corner"
    tracking: bool = True
    scanning: str = "on"
    fail_closed: bool = False
    epoch_after: int | None = None
    ring_entries: int | None = None
    pcap: str | None = None
    cache_counts: tuple | None = None
    idle_after: int | None = None
    sweep_after: int | None = None
    overload_frames: frozenset = frozenset()
    verdicts: bool = False
    stale_frames: frozenset = frozenset()
    returning_may_restart: bool = False


@dataclass
class FrameOutcome:
    index: int
    flow: int
    egress: bool
    tuser: int = 0
    reason: str = ""
    alert: bytes = b""
    verdict: tuple | None = None


@dataclass
class CaseOutcome:
    name: str
    frames: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    ranges: dict = field(default_factory=dict)
    sums: list = field(default_factory=list)
    returning: int = 0

    def count(self, index, amount=1):
        self.counters[index] = self.counters.get(index, 0) + amount


def alert_record(descriptor, port, verdict, image_gen):
    """Two 64-byte ring entries, timestamp left zero for the testbench to fill."""
    first = bytearray(64)
    first[0:16] = descriptor.src_ip.to_bytes(16, "big")
    first[16:32] = descriptor.dst_ip.to_bytes(16, "big")
    first[32:34] = descriptor.src_port.to_bytes(2, "little")
    first[34:36] = descriptor.dst_port.to_bytes(2, "little")
    first[36] = descriptor.protocol
    first[37] = int(descriptor.ipv6) | port << 1
    first[38] = verdict.action
    first[39] = verdict.recorded
    first[48:52] = verdict.occurrences.to_bytes(4, "little")
    first[52:56] = verdict.qualifying.to_bytes(4, "little")
    first[56:58] = verdict.deciding_sig.to_bytes(2, "little")
    first[58:60] = image_gen.to_bytes(2, "little")
    first[60:64] = descriptor.tcp_seq.to_bytes(4, "little")
    second = bytearray(64)
    for slot, (sig, end_offset) in enumerate(verdict.events):
        second[4 * slot:4 * slot + 2] = sig.to_bytes(2, "little")
        second[4 * slot + 2:4 * slot + 4] = end_offset.to_bytes(2, "little")
    return bytes(first + second)


def expect_case(pcap, signatures, port_ranges, tracking=False, image_gen=1,
                class_action=CLASS_ACTION_RESET, settings=None):
    """Outcome of every frame of a pcap, replayed from reset with one good image loaded."""
    if settings is None:
        settings = CaseSettings(tracking=tracking)
    tracking = settings.tracking
    flows = FlowModel(tracking=tracking, records=FLOW_RECORDS, free_list=FLOW_FREE_LIST)
    outcome = CaseOutcome(Path(pcap).stem)
    ring_room = None
    if settings.ring_entries is not None:
        ring_room = settings.ring_entries // 2 - 1
    for frame in load_case(pcap):
        if settings.sweep_after is not None and frame.index == settings.sweep_after + 1:
            flows.sweep()
        descriptor = parse(frame.data, frame.mac_error)
        port = frame.port
        own_flow = frame.index + NON_FLOW_BASE if tracking else frame.index
        outcome.count(RX_FRAMES + port)
        outcome.count(CLASS_FRAMES + descriptor.pkt_class)

        if descriptor.pkt_class == MAC_ERROR:
            outcome.count(MAC_ERROR_DROPS + port)
            outcome.frames.append(FrameOutcome(frame.index, own_flow, False, reason="mac_error"))
            continue
        if descriptor.pkt_class not in (TCP, UDP):
            if class_action >> descriptor.pkt_class & 1:
                outcome.count(CLASS_DROPS)
                outcome.frames.append(FrameOutcome(frame.index, own_flow, False,
                                                   reason=CLASS_NAMES[descriptor.pkt_class]))
            else:
                outcome.count(TX_FRAMES + port)
                outcome.frames.append(FrameOutcome(frame.index, own_flow, True,
                                                   STATUS_UNSCANNED << 2 | port))
            continue

        payload = descriptor.payload(frame.data)
        if settings.idle_after is not None and frame.index == settings.idle_after + 1:
            flows.expire()
        if frame.index in settings.stale_frames:
            flows.mark_stale(descriptor.flow_key())
        if (settings.returning_may_restart and settings.sweep_after is not None
                and frame.index > settings.sweep_after
                and descriptor.flow_key() in flows.swept_keys
                and descriptor.flow_key() not in flows.flows):
            outcome.returning += 1
        generation = image_gen
        if settings.epoch_after is not None and frame.index > settings.epoch_after:
            generation = image_gen + 1

        # Unscanned by policy: still looked up for order and drop-flow
        if settings.scanning != "on" or frame.index in settings.overload_frames:
            decision = flows.lookup(descriptor, payload, scanned=False)
            flag = flows.complete(decision, dropped=settings.fail_closed)
            no_image = settings.scanning == "no_image"
            if settings.fail_closed:
                outcome.count(NO_TABLE_DROPS if no_image else OVERLOAD_DROPS)
                outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, False,
                                                   reason="no_table" if no_image else "overload"))
            elif flag in (DROP_FLOW_FLAG, DROPPED_RANGE):
                outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, False,
                                                   reason=flag))
            else:
                outcome.count(NO_TABLE_FORWARDS if no_image else OVERLOAD_FORWARDS)
                outcome.count(TX_FRAMES + port)
                outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, True,
                                                   STATUS_UNSCANNED << 2 | port))
            continue

        decision = flows.lookup(descriptor, payload, image_generation=generation)
        carried = decision.carry_in
        events = find_events(signatures, carried + payload, len(carried))
        protocols = config.PROTO_TCP if descriptor.pkt_class == TCP else config.PROTO_UDP
        mask = port_group_mask(port_ranges, descriptor.src_port, descriptor.dst_port)
        verdict = decide(events, protocols, mask)
        outcome.count(VERDICTS + verdict.action)
        if verdict.matched:
            outcome.count(STAT_GROUPS + verdict.stat_group)
        if verdict.unrecorded:
            outcome.count(UNRECORDED, verdict.unrecorded)

        alert = b""
        if verdict.action != ACTION_PASS:
            if ring_room is None or ring_room > 0:
                alert = alert_record(descriptor, port, verdict, generation)
                outcome.count(ALERTS_WRITTEN)
                if ring_room is not None:
                    ring_room -= 1
            else:
                outcome.count(ALERTS_DROPPED)
        flag = flows.complete(decision, verdict.action)
        verdict_line = (verdict.action, verdict.stat_group if verdict.matched else -1,
                        verdict.unrecorded)
        if verdict.action in (ACTION_DROP, ACTION_DROP_FLOW):
            outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, False,
                                               reason="verdict", alert=alert,
                                               verdict=verdict_line))
        elif flag in (DROP_FLOW_FLAG, DROPPED_RANGE):
            outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, False,
                                               reason=flag, alert=alert, verdict=verdict_line))
        else:
            status = STATUS_ALERTED if verdict.action == ACTION_ALERT else STATUS_SCANNED
            outcome.count(TX_FRAMES + port)
            outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, True,
                                               status << 2 | port, alert=alert,
                                               verdict=verdict_line))

    if tracking:
        outcome.count(TCP_GAPS, flows.counts["gap"])
        outcome.count(TCP_RETRANSMISSIONS, flows.counts["retransmission"])
        outcome.count(TCP_OVERLAPS, flows.counts["overlap"])
        outcome.count(DROPPED_RANGE_DROPS, flows.dropped_range_drops)
        outcome.count(DROP_FLOW_DROPS, flows.drop_flow_drops)
        outcome.count(CARRY_MISMATCH, flows.carry_refusals)
        outcome.count(FLOW_LOOKUPS, flows.lookups)
        outcome.count(FLOW_NEW, flows.new_flows)
        outcome.count(FLOW_TCP_INIT, flows.counts[FIRST])
        outcome.count(FLOW_TCP_IN_ORDER, flows.counts[IN_ORDER])
        outcome.count(FLOW_COLLISIONS, flows.collisions)
        outcome.count(FLOW_TIMEOUTS, flows.timeouts)
        outcome.count(FLOW_STALE_RESTART, flows.stale_restarts)
        low, high = flows.sweep_freed_range()

        # A returning flow that restarts in place counts as a timeout, not as a new flow,
        # and its entry is not freed, so the sweep may free that many fewer
        if outcome.returning:
            outcome.sums.append(((FLOW_NEW, FLOW_TIMEOUTS),
                                 outcome.counters[FLOW_NEW] + outcome.counters[FLOW_TIMEOUTS]))
            outcome.ranges[FLOW_TIMEOUTS] = (outcome.counters[FLOW_TIMEOUTS],
                                             outcome.counters[FLOW_TIMEOUTS] + outcome.returning)
            outcome.ranges[FLOW_NEW] = (outcome.counters[FLOW_NEW] - outcome.returning,
                                        outcome.counters[FLOW_NEW])
            low = max(0, low - outcome.returning)
        if low == high:
            outcome.count(FLOW_SWEEP_FREED, high)
        else:
            outcome.ranges[FLOW_SWEEP_FREED] = (low, high)
        if settings.cache_counts is not None:
            for index, value in zip((FLOW_HITS, FLOW_MISSES, FLOW_JOINS), settings.cache_counts):
                outcome.count(index, value)
    return outcome


FNV_BASIS = 0x811C9DC5
FNV_PRIME = 0x01000193


def frame_hash(data):
    """FNV-1a of the bytes, folded with the length, as the testbench computes it."""
    value = FNV_BASIS
    for byte in data:
        value = ((value ^ byte) * FNV_PRIME) & 0xFFFFFFFF
    return value ^ len(data)


def case_digest(pcap):
    """Frame count and a digest of every frame, to check the testbench's pcap reader."""
    frames = load_case(pcap)
    digest = FNV_BASIS
    for frame in frames:
        digest = ((digest ^ frame_hash(frame.data)) * FNV_PRIME) & 0xFFFFFFFF
    return len(frames), digest


def write_expectations(outcome, path, pcap_name, sigs_name, tracking, digest, settings=None):
    lines = [f"# expected output of {pcap_name} with {sigs_name}, written by {SCRIPT}",
             f"case {outcome.name}",
             f"pcap {Path(pcap_name).stem}",
             f"digest {digest[0]} {digest[1]:08x}",
             f"tracking {int(tracking)}"]
    for frame in outcome.frames:
        if frame.egress:
            lines.append(f"egress {frame.index} {frame.flow} {frame.tuser:x}")
        else:
            lines.append(f"drop {frame.index} {frame.flow} {frame.reason}")
        if frame.alert:
            lines.append(f"alert {frame.index} {frame.alert.hex()}")
        if settings is not None and settings.verdicts and frame.verdict is not None:
            lines.append(f"verdict {frame.index} {frame.verdict[0]} {frame.verdict[1]} "
                         f"{frame.verdict[2]}")

    # Every counter of the block that this traffic can move, zero included
    listed = set(range(0, 40)) | set(range(STAT_GROUPS, STAT_GROUPS + 32))
    timing_dependent = {25, 26, 27, 28, 30, 32, 33, 37}
    if not tracking:
        timing_dependent |= {TCP_GAPS, TCP_RETRANSMISSIONS, TCP_OVERLAPS, DROP_FLOW_DROPS}
    else:
        listed |= {FLOW_LOOKUPS, FLOW_NEW, FLOW_TIMEOUTS, FLOW_TCP_INIT, FLOW_TCP_IN_ORDER,
                   FLOW_STALE_GEN}
        # Displacements follow from the pool size alone
        timing_dependent -= {CARRY_MISMATCH, DROPPED_RANGE_DROPS, FLOW_COLLISIONS}
    if settings is not None:
        if settings.scanning == "no_image":
            timing_dependent -= {NO_TABLE_FORWARDS, NO_TABLE_DROPS}
        if settings.scanning == "overload" or settings.overload_frames:
            timing_dependent -= {OVERLOAD_FORWARDS, OVERLOAD_DROPS}
        if settings.ring_entries is not None:
            timing_dependent -= {ALERTS_DROPPED}
        if settings.cache_counts is not None:
            listed |= {FLOW_HITS, FLOW_MISSES, FLOW_JOINS}
        if settings.sweep_after is not None:
            listed |= {FLOW_SWEEP_FREED}
        if settings.stale_frames:
            listed |= {FLOW_STALE_RESTART}
    for index in sorted(listed - timing_dependent):
        if index in outcome.ranges:
            lines.append(f"counter_range {index} {outcome.ranges[index][0]} {outcome.ranges[index][1]}")
        else:
            lines.append(f"counter {index} {outcome.counters.get(index, 0)}")
    for indices, total in outcome.sums:
        lines.append(f"counter_sum {total} {' '.join(str(index) for index in indices)}")
    Path(path).write_text("\n".join(lines) + "\n")


def write_image_file(sigs_path, path, geometry_name="full", seed=1):
    """Binary table image, written through a temporary file so parallel runs can share it."""
    from .image import write_image

    signatures, port_ranges = read_signature_file(sigs_path)
    tables = compile_tables(signatures, port_ranges, config.by_name(geometry_name), seed=seed)
    image = write_image(tables)
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    handle, temporary = tempfile.mkstemp(dir=path.parent)
    with os.fdopen(handle, "wb") as out:
        out.write(image)
    os.replace(temporary, path)
    return len(image)


# Cases written before the flow tracker, with every packet its own flow
UNTRACKED_CASES = {
    "headers": "corner", "truncated": "corner", "bad_length": "corner", "too_deep": "corner",
    "fragments": "corner", "non_l4": "corner", "split_chunk": "corner", "overlap": "corner",
    "short_sigs": "corner", "retransmit": "corner", "resend": "corner", "mac_error": "corner",
    "new_flows_4096": "sparse", "imix_1024_flows": "sparse", "imix_8_flows": "sparse",
}

# Later cases track flows unless they say otherwise. The pcap is the case name unless
# given. The policy, ring and bad-image cases take no carry across packets, so they
# leave tracking off and can run without the flow tracker.
NEW_CASES = {
    "flow_split_chunk": CaseSettings(pcap="split_chunk"),
    "flow_retransmit": CaseSettings(pcap="retransmit"),
    "flow_resend": CaseSettings(pcap="resend"),
    "flow_tcp_cases": CaseSettings(sigs="flow"),
    "flow_new_4096": CaseSettings(sigs="sparse", pcap="new_flows_4096"),
    "flow_back_to_back": CaseSettings(sigs="flow"),
    "flow_eight_flows": CaseSettings(sigs="flow"),
    "flow_drop_flow": CaseSettings(sigs="flow"),
    "flow_dropped_range": CaseSettings(sigs="flow"),
    "flow_mac_error": CaseSettings(sigs="flow"),
    "flow_syn_carry": CaseSettings(sigs="flow"),
    "flow_evict_remiss": CaseSettings(sigs="flow"),
    "flow_reset_before": CaseSettings(sigs="flow"),
    "flow_reset_resume": CaseSettings(sigs="flow"),
    "flow_epoch_switch": CaseSettings(sigs="flow", epoch_after=1),
    "flow_split_slices": CaseSettings(),
    "flow_truncated_options": CaseSettings(sigs="flow"),
    "flow_joined_miss": CaseSettings(sigs="flow", cache_counts=(0, 1, 2)),
    "flow_twelve_jumbos": CaseSettings(),
    "flow_new_4096_full": CaseSettings(sigs="flow"),
    "flow_timeout": CaseSettings(sigs="flow", idle_after=3),
    "flow_unscanned": CaseSettings(sigs="flow", overload_frames=frozenset({3})),
    "flow_pool_recycle": CaseSettings(sigs="flow", sweep_after=5023, returning_may_restart=True),
    "flow_timeout_return": CaseSettings(sigs="flow", sweep_after=4),
    "flow_random_1": CaseSettings(sigs="flow"),
    "flow_random_2": CaseSettings(sigs="flow"),
    "flow_evict_write_error": CaseSettings(sigs="flow", pcap="flow_evict_remiss",
                                          stale_frames=frozenset({5001})),
    "flow_reset_pending": CaseSettings(sigs="flow"),
    "flow_reset_pending_resume": CaseSettings(sigs="flow"),
    "flow_dram_slow": CaseSettings(sigs="flow", verdicts=True),
    "flow_new_drop": CaseSettings(sigs="flow", verdicts=True),
    "flow_alert_rate": CaseSettings(sigs="flow", verdicts=True),
    "flow_rate_small": CaseSettings(sigs="flow", pcap="rate_small"),
    "flow_imix_stall": CaseSettings(sigs="sparse", pcap="imix_1024_warm", verdicts=True),
    "flow_header_mix": CaseSettings(sigs="flow"),
    "flow_backpressure_drop": CaseSettings(sigs="flow", verdicts=True),
    "flow_reset_alerts": CaseSettings(sigs="flow"),
    "flow_reset_alerts_resume": CaseSettings(sigs="flow"),
    "flow_random_3": CaseSettings(sigs="flow"),
    "flow_epoch_load": CaseSettings(sigs="flow", epoch_after=1799),
    "flow_overload_backpressure": CaseSettings(sigs="flow", verdicts=True),
    "flow_deep_bytes": CaseSettings(sigs="flow"),
    "flow_row_crowd": CaseSettings(sigs="flow"),
    "flow_chain_return": CaseSettings(sigs="chain"),
    "flow_chain_split": CaseSettings(sigs="chain"),
    "flow_drop_hull": CaseSettings(sigs="drop_hull"),
    "flow_equal_seeds": CaseSettings(sigs="equal_seeds", verdicts=True),
    "ring_full": CaseSettings(pcap="short_sigs", tracking=False, ring_entries=8),
    "no_image_open": CaseSettings(pcap="split_chunk", tracking=False, scanning="no_image"),
    "no_image_closed": CaseSettings(pcap="split_chunk", tracking=False, scanning="no_image",
                                    fail_closed=True),
    "overload_open": CaseSettings(pcap="split_chunk", tracking=False, scanning="overload"),
    "overload_closed": CaseSettings(pcap="split_chunk", tracking=False, scanning="overload",
                                    fail_closed=True),
}

# Cases of that list whose flows carry matches across packets. With the flow tracker in the
# top level their expectations need the flow model.
CROSS_PACKET_CASES = {"split_chunk", "overlap", "retransmit", "resend"}

# Kept for the tests that still look a set up by pcap name
CASE_SIGNATURES = {name: sigs for name, sigs in UNTRACKED_CASES.items() if sigs != "corner"}


def all_cases():
    """Every expectation file with its pcap and settings."""
    cases = {}
    for name, sigs in UNTRACKED_CASES.items():
        cases[name] = (name, CaseSettings(sigs=sigs, tracking=name in CROSS_PACKET_CASES))
    for name, settings in NEW_CASES.items():
        cases[name] = (settings.pcap or name, settings)
    return cases


def expect_named_case(cases_dir, name, pcap_name, settings, sets):
    if settings.sigs not in sets:
        sets[settings.sigs] = read_signature_file(cases_dir / f"{settings.sigs}.sigs")
    signatures, port_ranges = sets[settings.sigs]
    pcap = cases_dir / f"{pcap_name}.pcap"
    outcome = expect_case(pcap, signatures, port_ranges, settings=settings)
    outcome.name = name
    return outcome, pcap


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", type=Path, default=CASES)
    parser.add_argument("--image", nargs=2, metavar=("SIGS", "OUT"),
                        help="write only the binary table image of a signature set")
    parser.add_argument("--geometry", default="full")
    args = parser.parse_args()

    if args.image:
        size = write_image_file(args.image[0], args.image[1], args.geometry)
        print(f"{args.image[1]}: {size} bytes")
        return

    sets = {}
    for name, (pcap_name, settings) in sorted(all_cases().items()):
        outcome, pcap = expect_named_case(args.cases, name, pcap_name, settings, sets)
        out = args.cases / f"{name}.expect"
        write_expectations(outcome, out, pcap.name, f"{settings.sigs}.sigs", settings.tracking,
                           case_digest(pcap), settings)
        leaving = sum(frame.egress for frame in outcome.frames)
        alerts = sum(bool(frame.alert) for frame in outcome.frames)
        print(f"{out.name}: {len(outcome.frames)} frames, {leaving} leave, {alerts} alerts")


if __name__ == "__main__":
    main()
