#!/usr/bin/env python3
"""Write the parser unit test's own directed and random header frames as pcaps."""

import argparse
import random
import struct
from pathlib import Path

OUT = Path(__file__).resolve().parent / "cases"
SCRIPT = "dv/unit/parser/gen_parser_frames.py"
MAC_HEADER = bytes.fromhex("020000000002020000000001")


def ethernet(ethertype, tags=()):
    data = MAC_HEADER
    for tag_type in tags:
        data += struct.pack(">HH", tag_type, 0x0123)
    return data + struct.pack(">H", ethertype)


def ipv4(protocol, body_len, options=b"", fragment=0, version=4, ihl=None, total=None):
    header_len = 20 + len(options)
    ihl = header_len // 4 if ihl is None else ihl
    total = header_len + body_len if total is None else total
    return struct.pack(">BBHHHBBH4s4s", (version << 4) | ihl, 0, total, 7, fragment, 64,
                       protocol, 0, bytes([10, 9, 8, 7]), bytes([192, 0, 2, 33])) + options


def ipv6(next_header, payload_len, version=6, flow=0):
    return struct.pack(">IHBB16s16s", (version << 28) | flow, payload_len, next_header, 64,
                       bytes(range(0x20, 0x30)), bytes(range(0x40, 0x50)))


def extension(next_header, kind, length=8, fragment=0):
    if kind == 44:
        return struct.pack(">BBHI", next_header, 0, fragment, 0x55AA)
    return bytes([next_header, length // 8 - 1]) + bytes(length - 2)


def tcp(sport, dport, seq, flags, header_len=20, data_offset=None):
    data_offset = header_len // 4 if data_offset is None else data_offset
    return struct.pack(">HHIIBBHHH", sport, dport, seq, 1, data_offset << 4, flags, 8192, 0,
                       0) + bytes([1]) * (header_len - 20)


def udp(sport, dport, length):
    return struct.pack(">HHHH", sport, dport, length, 0)


def pad(frame):
    return frame + bytes(max(0, 60 - len(frame)))


def directed_frames():
    frames = []

    def add(data, note):
        frames.append((bytes(data), note))

    # An extension header whose minimum size ends past the frame, with a
    # readable length byte that would take it past byte 256
    chain = extension(0, 0, 144)
    frame = ethernet(0x86DD) + ipv6(0, 149) + chain
    frame += bytes([59, 15, 0, 0, 0])
    add(frame, "hop-by-hop at 198 in a 203-byte frame, long length byte")

    # Longest IPv4 and TCP headers behind two tags
    body = b"payload after long headers"
    segment = tcp(1000, 2000, 0x01020304, 0x18, header_len=60) + body
    add(ethernet(0x0800, (0x88A8, 0x8100)) +
        ipv4(6, len(segment), options=bytes([1]) * 40) + segment,
        "two tags, 60-byte ipv4 and tcp headers")

    # Four extension headers, the fourth ending past byte 256
    chain = (extension(43, 0, 48) + extension(60, 43, 48) + extension(60, 60, 48) +
             extension(6, 60, 48))
    segment = tcp(1, 2, 3, 0x02) + b"x" * 8
    add(ethernet(0x86DD, (0x8100, 0x8100)) + ipv6(0, len(chain) + len(segment)) + chain + segment,
        "four 48-byte extension headers behind two tags")

    # Four extension headers, TCP header ending past byte 256
    chain = (extension(43, 0, 40) + extension(60, 43, 40) + extension(44, 60, 40) +
             extension(6, 44, 8))
    segment = tcp(1, 2, 3, 0x02, header_len=40) + b"y" * 8
    add(ethernet(0x86DD) + ipv6(0, len(chain) + len(segment)) + chain + segment,
        "four extension headers, tcp ends at byte 270")

    # Extension header ending at the IP end, with TCP behind it
    chain = extension(6, 0, 16)
    add(pad(ethernet(0x86DD) + ipv6(0, len(chain)) + chain + tcp(5, 6, 7, 0x10)),
        "extension header ends at the ip end, tcp beyond it")

    # Fifth extension header is a fragment with M set
    chain = (extension(60, 0) + extension(60, 60) + extension(60, 60) + extension(44, 60) +
             extension(17, 44, fragment=1))
    add(ethernet(0x86DD) + ipv6(0, len(chain) + 8) + chain + udp(1, 2, 8),
        "fifth extension header is a fragment")

    # IPv4 fragment offset only, with DF
    segment = udp(7, 8, 12) + b"frag"
    add(pad(ethernet(0x0800) + ipv4(17, len(segment), fragment=0x4001) + segment),
        "ipv4 fragment offset 1 with df")

    # Extension headers ending exactly at the IP end
    chain = extension(59, 0, 16)
    add(pad(ethernet(0x86DD) + ipv6(0, len(chain)) + chain), "hop-by-hop ends at the ip end")
    chain = extension(6, 44, fragment=1)
    add(pad(ethernet(0x86DD) + ipv6(44, len(chain)) + chain), "fragment header ends at the ip end")

    # Tag types where a third tag would sit, behind one tag only
    segment = tcp(9, 10, 11, 0x10) + b"z" * 6
    add(ethernet(0x86DD, (0x8100,)) + ipv6(6, len(segment), flow=0x8100) + segment,
        "one tag, ipv6 flow label 0x8100 where a third tag would be")
    add(ethernet(0x0800, (0x88A8,)) + ipv4(6, len(segment), total=0x88A8) + segment,
        "one tag, ipv4 total length 0x88a8 where a third tag would be")

    # IPv4 total length against the header length, with a protocol that stops there
    add(pad(ethernet(0x0800) + ipv4(1, 8, total=16) + bytes(8)), "icmp, total length 16")
    add(pad(ethernet(0x0800) + ipv4(1, 0, total=20)), "icmp, total length 20, no payload")
    add(pad(ethernet(0x0800) + ipv4(1, 0, options=bytes(8), total=24)),
        "icmp, total length 24 below ihl 7")

    # UDP exactly filling the IP payload behind padding
    segment = udp(53, 5353, 9) + b"!"
    add(pad(ethernet(0x0800, (0x8100,)) + ipv4(17, len(segment)) + segment),
        "udp one byte, padded, one tag")

    # Longest frame the block takes, and one byte more
    for length in (9216, 9217):
        head = ethernet(0x0800) + ipv4(6, length - 34) + tcp(80, 8080, 77, 0x18)
        add(head + b"j" * (length - len(head)), f"tcp frame of {length} bytes")
    return frames


def random_frame(rng):
    """A random header stack, with now and then a wrong length or a cut."""
    tags = tuple(rng.choice((0x8100, 0x88A8)) for _ in range(rng.choice((0, 0, 1, 2, 3))))
    body = bytes(rng.getrandbits(8) for _ in range(rng.randrange(0, 300)))
    l4_kind = rng.choice((6, 6, 17, 17, 1, 58))
    if l4_kind == 6:
        l4 = tcp(rng.getrandbits(16), rng.getrandbits(16), rng.getrandbits(32),
                 rng.getrandbits(8), header_len=rng.choice((20, 24, 32, 60)))
        if rng.random() < 0.08:
            l4 = l4[:12] + bytes([rng.randrange(16) << 4]) + l4[13:]
    elif l4_kind == 17:
        length = 8 + len(body)
        if rng.random() < 0.1:
            length = rng.getrandbits(16)
        l4 = udp(rng.getrandbits(16), rng.getrandbits(16), length)
    else:
        l4 = bytes([8, 0, 0, 0])
    segment = l4 + body

    network = rng.choice(("v4", "v4", "v6", "v6", "other"))
    if network == "v4":
        options = bytes([1]) * (4 * rng.choice((0, 0, 1, 3, 10)))
        fragment = rng.choice((0, 0, 0, 0x4000, 0x2000, 0x0010))
        total = None
        ihl = None
        if rng.random() < 0.08:
            total = rng.getrandbits(16) if rng.random() < 0.5 else rng.randrange(64)
        if rng.random() < 0.04:
            ihl = rng.randrange(5)
        ip = ipv4(l4_kind, len(segment), options=options, fragment=fragment, ihl=ihl,
                  total=total, version=4 if rng.random() > 0.03 else 6)
        frame = ethernet(0x0800, tags) + ip + segment
    elif network == "v6":
        kinds = [rng.choice((0, 43, 60, 44)) for _ in range(rng.choice((0, 1, 2, 3, 4, 4, 5)))]
        chain = b""
        for index, kind in enumerate(kinds):
            following = kinds[index + 1] if index + 1 < len(kinds) else l4_kind
            length = 8 * rng.choice((1, 1, 2, 5, 12))
            fragment = rng.choice((0, 0, 0, 1, 8))
            chain += extension(following, kind, length, fragment)
        payload_len = len(chain) + len(segment)
        if rng.random() < 0.08:
            payload_len = rng.getrandbits(16) if rng.random() < 0.5 else rng.randrange(payload_len)
        first = kinds[0] if kinds else l4_kind
        flow = rng.choice((0, 0, 0x8100, 0x88A8, rng.getrandbits(20)))
        frame = (ethernet(0x86DD, tags) +
                 ipv6(first, payload_len, version=6 if rng.random() > 0.03 else 4, flow=flow) +
                 chain + segment)
    else:
        frame = ethernet(rng.choice((0x0806, 0x88CC, 0x8847)), tags) + bytes(46)
    frame = pad(frame)
    if rng.random() < 0.2:
        frame = frame[:rng.randrange(60, len(frame) + 1)]
    return frame[:9216]


def write_pcap(path, frames):
    data = struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, 1)
    for index, frame in enumerate(frames):
        data += struct.pack("<IIII", 1, index, len(frame), len(frame)) + frame
    path.write_bytes(data)


def write_case(name, frames, rng=None):
    write_pcap(OUT / f"{name}.pcap", [frame for frame, _ in frames])
    lines = [f"# {name}.pcap ingress port and mac error, written by {SCRIPT}"]
    for index, (_, note) in enumerate(frames):
        mac_error = int(rng is not None and rng.random() < 0.03)
        row = f"{index % 4} {mac_error}"
        lines.append(f"{row}  # {note}" if note else row)
    (OUT / f"{name}.ingress.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=1500, help="random frames")
    args = parser.parse_args()
    OUT.mkdir(exist_ok=True)
    write_case("directed", directed_frames())
    rng = random.Random(2024)
    frames = [(random_frame(rng), "") for _ in range(args.count)]
    write_case("random_headers", frames, rng)


if __name__ == "__main__":
    main()
