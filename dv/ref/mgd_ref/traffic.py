"""Test traffic: pcap files and their ingress side files."""

import struct
from dataclasses import dataclass
from pathlib import Path

PCAP_MAGIC = 0xA1B2C3D4
PCAP_MAGIC_NS = 0xA1B23C4D
LINKTYPE_ETHERNET = 1

CLASS_NAMES = ("tcp", "udp", "not_ip", "not_l4", "fragment", "truncated", "bad_length",
               "too_deep", "mac_error")


@dataclass
class IngressFrame:
    index: int
    data: bytes
    port: int = 0
    mac_error: bool = False
    expect_class: str | None = None
    note: str = ""
    time_ns: int = 0


def read_pcap(path):
    """Return (time_ns, bytes) for every record of a little- or big-endian pcap."""
    raw = Path(path).read_bytes()
    if len(raw) < 24:
        raise ValueError(f"{path}: too short for a pcap header")
    for order in ("<", ">"):
        magic, = struct.unpack(order + "I", raw[:4])
        if magic in (PCAP_MAGIC, PCAP_MAGIC_NS):
            break
    else:
        raise ValueError(f"{path}: not a pcap file")
    nanoseconds = magic == PCAP_MAGIC_NS
    _, _, _, _, snaplen, linktype = struct.unpack(order + "HHiIII", raw[4:24])
    if linktype != LINKTYPE_ETHERNET:
        raise ValueError(f"{path}: link type {linktype}, expected Ethernet")
    records = []
    offset = 24
    while offset < len(raw):
        if offset + 16 > len(raw):
            raise ValueError(f"{path}: record header cut at byte {offset}")
        seconds, fraction, captured, original = struct.unpack(order + "IIII", raw[offset:offset + 16])
        offset += 16
        if captured != original:
            raise ValueError(f"{path}: record at {offset} captured {captured} of {original} bytes")
        data = raw[offset:offset + captured]
        if len(data) != captured:
            raise ValueError(f"{path}: record data cut at byte {offset}")
        offset += captured
        time_ns = seconds * 1_000_000_000 + (fraction if nanoseconds else fraction * 1000)
        records.append((time_ns, bytes(data)))
    return records


def read_ingress(path):
    """Read an ingress side file: port, mac error and intended class per frame."""
    rows = []
    for line in Path(path).read_text().splitlines():
        text, _, note = line.partition("#")
        fields = text.split()
        if not fields:
            continue
        port, mac_error = int(fields[0]), int(fields[1])
        expect = fields[2] if len(fields) > 2 else None
        if expect is not None and expect not in CLASS_NAMES:
            raise ValueError(f"{path}: unknown class {expect!r}")
        rows.append((port, bool(mac_error), expect, note.strip()))
    return rows


def load_case(pcap_path):
    """Frames of a case, with the side file next to the pcap applied when it exists."""
    pcap_path = Path(pcap_path)
    records = read_pcap(pcap_path)
    side = pcap_path.with_suffix(".ingress.txt")
    rows = read_ingress(side) if side.exists() else [(0, False, None, "")] * len(records)
    if len(rows) != len(records):
        raise ValueError(f"{side}: {len(rows)} rows for {len(records)} frames")
    frames = []
    for index, ((time_ns, data), (port, mac_error, expect, note)) in enumerate(zip(records, rows)):
        frames.append(IngressFrame(index, data, port, mac_error, expect, note, time_ns))
    return frames
