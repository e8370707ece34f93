#!/usr/bin/env python3
"""Write the line-rate and flow-tracker cases that are too large to commit.

Each case goes to build/cases/ as a pcap, its ingress side file and the reference
model's expectation. A case is written again only when this script or the reference
model has changed since it was last written.
"""

import argparse
import hashlib
import random
import sys
from pathlib import Path

from scapy.all import Ether, Raw
from scapy.utils import RawPcapWriter

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/tests/gen"))
sys.path.insert(0, str(ROOT / "dv/ref"))

from gen_pcaps import (FILLER, MAC_A, MAC_B, MAX_FRAME, MIN_FRAME, TIME_BASE,  # noqa: E402
                       Frame, TcpFlow, flow_group, row_seed, tribica_hash, unscanned_jumbos)
from mgd_ref.compiler import read_signature_file  # noqa: E402
from mgd_ref.expect import (CaseSettings, case_digest, expect_case,  # noqa: E402
                            write_expectations)

OUT = ROOT / "build/cases"
SCRIPT = "dv/tests/gen/gen_rate_cases.py"
SIGS = ROOT / "dv/tests/cases/flow.sigs"
FILLER_TABLE = bytes(FILLER[value % len(FILLER)] for value in range(256))

# Flow seeds of the DR-32 case: the fingerprint base equals the left-row base, so two
# flows on one left row share a fingerprint once three more hash bits agree
EQUAL_SEEDS = (0x1234_5678, 0x9ABC_DEF0, 0x1234_5678)
INDEX_ROW_BITS = 10
FINGERPRINT_BITS = 13


def filler(rng, count):
    return rng.randbytes(count).translate(FILLER_TABLE)


def room(frame_len):
    return frame_len - 54


# Line-rate cases

def eight_flows(rng, base):
    return [TcpFlow(f"10.{base}.0.{index + 1}", "10.250.0.1", 30000 + index, 80,
                    seq=rng.getrandbits(32), port=index % 4) for index in range(8)]


def marked_payload(rng, length, round_number, flow_index, carried):
    """Filler with SPLITSIG split across this packet and the flow's next on some rounds,
    and an alerting Zq# on others. carried is the second half owed from the last one."""
    body = carried + filler(rng, length - len(carried))
    owed = b""
    if round_number % 16 == flow_index * 2 % 16 and length >= 6:
        cut = 2 + (round_number + flow_index) % 5
        body = body[:length - cut] + b"SPLITSIG"[:cut]
        owed = b"SPLITSIG"[cut:]
    elif round_number % 32 == (flow_index * 5 + 3) % 32 and length >= 3 + len(carried):
        body = body[:len(carried)] + b"Zq#" + body[len(carried) + 3:]
    return body[:length], owed


def round_robin_cases(rng, count, sizes):
    """Eight flows in turn, frame sizes (FCS included) drawn by sizes()."""
    flows = eight_flows(rng, 60)
    owed = [b""] * 8
    frames = []
    for index in range(count):
        flow_index = index % 8
        length = sizes() - 4
        payload_room = room(length)
        if payload_room < len(owed[flow_index]):
            payload_room = len(owed[flow_index])
        payload, owed[flow_index] = marked_payload(rng, payload_room, index // 8, flow_index,
                                                   owed[flow_index])
        frames.append(flows[flow_index].segment(payload))
    return frames


def minimum_eight_cases(count):
    rng = random.Random(211)
    return round_robin_cases(rng, count, lambda: MIN_FRAME + 4)


def jumbo_eight_cases(count):
    rng = random.Random(223)
    return round_robin_cases(rng, count, lambda: MAX_FRAME + 4)


def uniform_eight_cases(count):
    rng = random.Random(227)
    return round_robin_cases(rng, count, lambda: rng.randint(MIN_FRAME + 4, MAX_FRAME + 4))


# Flow tracker cases

def dram_flow_cases(flows, frames_measured):
    """Every flow once to set it up, a pause of unscanned jumbos, then the measured pass
    in random order, so nearly every lookup misses the cache and reads DRAM."""
    rng = random.Random(229)
    group = flow_group(flows, 40, rng)
    frames = [group[index].segment(filler(rng, 6), note="first pass") for index in range(flows)]
    for index in range(frames_measured):
        flow = rng.randrange(flows)
        head = b"Zq#" if index % 97 == 0 else b""
        frames.append(group[flow].segment(head + filler(rng, 6 - len(head)), note="measured pass"))
    return frames


def flow_hash(words, base):
    folded = 0
    for position, word in enumerate(words):
        folded ^= tribica_hash(word, row_seed(base, position))
    return folded


def words_of(flow):
    words = [0] * 10
    words[0] = int.from_bytes(bytes(map(int, flow.src.split("."))), "big")
    words[4] = int.from_bytes(bytes(map(int, flow.dst.split("."))), "big")
    words[8] = flow.sport << 16 | flow.dport
    words[9] = 6 << 1
    return words


def fingerprint_twin(flow, rng):
    """A flow with the same left row and fingerprint as flow under EQUAL_SEEDS."""
    want = flow_hash(words_of(flow), EQUAL_SEEDS[0]) >> (32 - FINGERPRINT_BITS)
    for sport in range(1024, 65536):
        other = TcpFlow("10.77.0.2", flow.dst, sport, flow.dport, seq=rng.getrandbits(32))
        if flow_hash(words_of(other), EQUAL_SEEDS[0]) >> (32 - FINGERPRINT_BITS) == want:
            return other
    raise ValueError("no source port gives the fingerprint")


def spacer(count, note):
    """Non-IP frames that take wire time and no flow."""
    packet = Ether(src=MAC_A, dst=MAC_B, type=0x88B5) / Raw(bytes(MIN_FRAME - 14))
    return [Frame(packet, note=note, expect="not_ip") for _ in range(count)]


def shed_order_cases(rounds=6):
    """Flow G is installed first, and flow F, on G's left row with G's fingerprint, right
    behind it, so G is F's first candidate. F sends a packet every round, so its entry
    stays while G's ages out of the cache. Then F sends a jumbo that ends in a drop-flow
    signature, with three packets of 15 cells right behind it, and one more once the jumbo
    has gone. The jumbo's 144 cells stay below the testbench's threshold of 150, and the
    jumbo with a packet behind it passes it. Runs of minimum-size non-IP frames let the
    buffer drain before every packet of F that must find it below the threshold."""
    rng = random.Random(233)
    owner = TcpFlow("10.77.0.1", "10.250.0.9", 41000, 80, seq=rng.getrandbits(32))
    twin = fingerprint_twin(owner, rng)
    frames = [twin.segment(filler(rng, 6), note="G installs")]
    frames.append(owner.segment(filler(rng, 6), note="F false-matches G and installs"))
    for index in range(rounds):
        frames += unscanned_jumbos(120, "wire time while G ages")
        frames += spacer(200, "lets the jumbos leave")
        frames.append(owner.segment(filler(rng, 6), note=f"F keeps its entry {index}"))
    frames += spacer(200, "lets F's packet leave")
    body = filler(rng, room(MAX_FRAME) - 8) + b"KILLFLOW"
    frames.append(owner.segment(body, note="F jumbo with drop-flow"))
    for index in range(3):
        frames.append(owner.segment(filler(rng, 900), note=f"F behind the jumbo {index}"))
    frames += spacer(1500, "lets the jumbo and the packets behind it leave")
    frames.append(owner.segment(filler(rng, 6), note="F after the jumbo"))
    return frames


def shed_order_overloaded():
    frames = shed_order_cases()
    return frozenset(index for index, frame in enumerate(frames)
                     if frame.note.startswith("F behind the jumbo"))


def head_shed_cases(flows=2048):
    """Flows set up twice as many as the cache holds, then a second group as large, then
    the first group again, each flow once, while the testbench holds the DRAM."""
    rng = random.Random(239)
    first = flow_group(flows, 48, rng)
    second = flow_group(flows, 50, rng)
    frames = [flow.segment(filler(rng, 6), note="first group") for flow in first]
    frames += [flow.segment(filler(rng, 6), note="second group") for flow in second]
    frames += [flow.segment(filler(rng, 6), note="first group again") for flow in first]
    return frames


# Output

def write_pcap(name, frames):
    path = OUT / f"{name}.pcap"
    with RawPcapWriter(str(path), linktype=1, sync=False) as writer:
        writer.write_header(None)
        for index, frame in enumerate(frames):
            writer.write_packet(frame.data, sec=TIME_BASE // 1_000_000,
                                usec=TIME_BASE % 1_000_000 + index)
    lines = [f"# {name}.pcap ingress port, mac error and class, written by {SCRIPT}"]
    for frame in frames:
        note = f"  # {frame.note}" if frame.note else ""
        lines.append(f"{frame.port} {int(frame.mac_error)} {frame.expect}{note}")
    (OUT / f"{name}.ingress.txt").write_text("\n".join(lines) + "\n")
    return path


# Case name: pcap name, frames and the reference model's settings
CASES = {
    "rate_min_eight": ("rate_min_eight", lambda: minimum_eight_cases(4096), {}),
    "rate_min_eight_long": ("rate_min_eight_long", lambda: minimum_eight_cases(16384), {}),
    "rate_jumbo_eight": ("rate_jumbo_eight", lambda: jumbo_eight_cases(128), {}),
    "rate_jumbo_eight_long": ("rate_jumbo_eight_long", lambda: jumbo_eight_cases(384), {}),
    "rate_uniform_eight": ("rate_uniform_eight", lambda: uniform_eight_cases(256), {}),
    "rate_uniform_eight_long": ("rate_uniform_eight_long",
                                lambda: uniform_eight_cases(4096), {}),
    "flow_dram_pass": ("flow_dram_pass", lambda: dram_flow_cases(4096, 8192), {}),
    "flow_shed_order_open": ("flow_shed_order", shed_order_cases,
                             {"overload": shed_order_overloaded}),
    "flow_shed_order_closed": ("flow_shed_order", shed_order_cases,
                               {"overload": shed_order_overloaded, "fail_closed": True}),
    "flow_head_shed": ("flow_head_shed", head_shed_cases, {}),
}


def stamp():
    digest = hashlib.sha256()
    for path in [Path(__file__), ROOT / "dv/tests/gen/gen_pcaps.py", SIGS,
                 *sorted((ROOT / "dv/ref/mgd_ref").glob("*.py"))]:
        digest.update(path.read_bytes())
    return digest.hexdigest()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("names", nargs="*", help="cases to write (default: all but the long ones)")
    parser.add_argument("--long", action="store_true", help="write the long cases of make rate")
    args = parser.parse_args()
    OUT.mkdir(parents=True, exist_ok=True)
    signatures, port_ranges = read_signature_file(SIGS)
    current = stamp()
    written = {}
    names = args.names or [name for name in CASES if name.endswith("_long") == args.long]
    for name in names:
        pcap_name, build, options = CASES[name]
        stamp_file = OUT / f"{name}.stamp"
        if stamp_file.exists() and stamp_file.read_text() == current:
            continue
        if pcap_name not in written:
            written[pcap_name] = write_pcap(pcap_name, build())
        pcap = written[pcap_name]
        settings = CaseSettings(sigs="flow", verdicts=True,
                                fail_closed=options.get("fail_closed", False))
        if "overload" in options:
            settings.overload_frames = options["overload"]()
        outcome = expect_case(pcap, signatures, port_ranges, settings=settings)
        outcome.name = name
        write_expectations(outcome, OUT / f"{name}.expect", pcap.name, "flow.sigs", True,
                           case_digest(pcap), settings)
        stamp_file.write_text(current)
        leaving = sum(frame.egress for frame in outcome.frames)
        print(f"{name}: {len(outcome.frames)} frames, {leaving} leave")


if __name__ == "__main__":
    main()
