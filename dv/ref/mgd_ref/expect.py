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
from .flow_model import FlowModel  # noqa: E402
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
CLASS_DROPS = 29
ALERTS_WRITTEN = 31
TCP_GAPS, TCP_RETRANSMISSIONS, TCP_OVERLAPS = 34, 35, 36
DROP_FLOW_DROPS = 38
UNRECORDED = 39
STAT_GROUPS = 64

STATUS_SCANNED, STATUS_ALERTED, STATUS_UNSCANNED = 0, 1, 2
ACTION_PASS, ACTION_ALERT, ACTION_DROP, ACTION_DROP_FLOW = range(4)


@dataclass
class FrameOutcome:
    index: int
    flow: int
    egress: bool
    tuser: int = 0
    reason: str = ""
    alert: bytes = b""


@dataclass
class CaseOutcome:
    name: str
    frames: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)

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
                class_action=CLASS_ACTION_RESET):
    """Outcome of every frame of a pcap, replayed from reset with one good image loaded."""
    flows = FlowModel(tracking=tracking)
    outcome = CaseOutcome(Path(pcap).stem)
    for frame in load_case(pcap):
        descriptor = parse(frame.data, frame.mac_error)
        port = frame.port
        outcome.count(RX_FRAMES + port)
        outcome.count(CLASS_FRAMES + descriptor.pkt_class)

        if descriptor.pkt_class == MAC_ERROR:
            outcome.count(MAC_ERROR_DROPS + port)
            outcome.frames.append(FrameOutcome(frame.index, frame.index, False, reason="mac_error"))
            continue
        if descriptor.pkt_class not in (TCP, UDP):
            if class_action >> descriptor.pkt_class & 1:
                outcome.count(CLASS_DROPS)
                outcome.frames.append(FrameOutcome(frame.index, frame.index, False,
                                                   reason=CLASS_NAMES[descriptor.pkt_class]))
            else:
                outcome.count(TX_FRAMES + port)
                outcome.frames.append(FrameOutcome(frame.index, frame.index, True,
                                                   STATUS_UNSCANNED << 2 | port))
            continue

        payload = descriptor.payload(frame.data)
        decision = flows.lookup(descriptor, payload)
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
            alert = alert_record(descriptor, port, verdict, image_gen)
            outcome.count(ALERTS_WRITTEN)
        if decision.drop_flow:
            outcome.count(DROP_FLOW_DROPS)
            outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, False,
                                               reason="drop_flow_flag", alert=alert))
        elif verdict.action in (ACTION_DROP, ACTION_DROP_FLOW):
            outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, False,
                                               reason="verdict", alert=alert))
        else:
            status = STATUS_ALERTED if verdict.action == ACTION_ALERT else STATUS_SCANNED
            outcome.count(TX_FRAMES + port)
            outcome.frames.append(FrameOutcome(frame.index, decision.flow_id, True,
                                               status << 2 | port, alert=alert))
        flows.complete(decision.flow_id, verdict.action == ACTION_DROP_FLOW)

    if tracking:
        outcome.count(TCP_GAPS, flows.counts["gap"])
        outcome.count(TCP_RETRANSMISSIONS, flows.counts["retransmission"])
        outcome.count(TCP_OVERLAPS, flows.counts["overlap"])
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


def write_expectations(outcome, path, pcap_name, sigs_name, tracking, digest):
    lines = [f"# expected output of {pcap_name} with {sigs_name}, written by {SCRIPT}",
             f"case {outcome.name}",
             f"digest {digest[0]} {digest[1]:08x}",
             f"tracking {int(tracking)}"]
    for frame in outcome.frames:
        if frame.egress:
            lines.append(f"egress {frame.index} {frame.flow} {frame.tuser:x}")
        else:
            lines.append(f"drop {frame.index} {frame.flow} {frame.reason}")
        if frame.alert:
            lines.append(f"alert {frame.index} {frame.alert.hex()}")
    # Every counter of the block that this traffic can move, zero included
    listed = set(range(0, 40)) | set(range(STAT_GROUPS, STAT_GROUPS + 32))
    timing_dependent = {25, 26, 27, 28, 30, 32, 33, 37}
    if not tracking:
        timing_dependent |= {TCP_GAPS, TCP_RETRANSMISSIONS, TCP_OVERLAPS, DROP_FLOW_DROPS}
    for index in sorted(listed - timing_dependent):
        lines.append(f"counter {index} {outcome.counters.get(index, 0)}")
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


# Which signature set goes with which case
CASE_SIGNATURES = {
    "imix_1024_flows": "sparse",
    "imix_8_flows": "sparse",
    "new_flows_4096": "sparse",
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", type=Path, default=CASES)
    parser.add_argument("--tracking", action="store_true",
                        help="flows tracked across packets (off until the flow tracker is built)")
    parser.add_argument("--image", nargs=2, metavar=("SIGS", "OUT"),
                        help="write only the binary table image of a signature set")
    parser.add_argument("--geometry", default="full")
    args = parser.parse_args()

    if args.image:
        size = write_image_file(args.image[0], args.image[1], args.geometry)
        print(f"{args.image[1]}: {size} bytes")
        return

    sets = {}
    for pcap in sorted(args.cases.glob("*.pcap")):
        sigs_name = CASE_SIGNATURES.get(pcap.stem, "corner")
        if sigs_name not in sets:
            sets[sigs_name] = read_signature_file(args.cases / f"{sigs_name}.sigs")
        signatures, port_ranges = sets[sigs_name]
        outcome = expect_case(pcap, signatures, port_ranges, tracking=args.tracking)
        out = args.cases / f"{pcap.stem}.expect"
        write_expectations(outcome, out, pcap.name, f"{sigs_name}.sigs", args.tracking,
                           case_digest(pcap))
        leaving = sum(frame.egress for frame in outcome.frames)
        alerts = sum(bool(frame.alert) for frame in outcome.frames)
        print(f"{out.name}: {len(outcome.frames)} frames, {leaving} leave, {alerts} alerts")


if __name__ == "__main__":
    main()
