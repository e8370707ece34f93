#!/usr/bin/env python3
"""Write the top-level test pcaps, their ingress side files and signature sets."""

import argparse
import random
from pathlib import Path

from scapy.all import (ARP, ICMP, IP, IPv6, TCP, UDP, Dot1AD, Dot1Q, Ether,
                       ICMPv6EchoRequest, IPOption, IPv6ExtHdrDestOpt,
                       IPv6ExtHdrFragment, IPv6ExtHdrHopByHop,
                       IPv6ExtHdrRouting, LLC, PadN, Raw, wrpcap)

CASES = Path(__file__).resolve().parents[1] / "cases"
SCRIPT = "dv/tests/gen/gen_pcaps.py"

# pcap time of the first packet of every file; one microsecond apart after it
TIME_BASE = 1_000_000
MIN_FRAME = 60
MAX_FRAME = 9212
MAC_A = "02:00:00:00:00:01"
MAC_B = "02:00:00:00:00:02"


# Class names in code order, as the parser assigns them
CLASS_NAMES = ("tcp", "udp", "not_ip", "not_l4", "fragment", "truncated", "bad_length",
               "too_deep", "mac_error")


class Frame:
    def __init__(self, data, port=0, mac_error=False, note="", expect=None):
        self.data = bytes(data)
        self.port = port
        self.mac_error = mac_error
        self.note = note
        self.expect = expect


def pad(data):
    data = bytes(data)
    return data + bytes(max(0, MIN_FRAME - len(data)))


def ether(ethertype=None):
    if ethertype is None:
        return Ether(src=MAC_A, dst=MAC_B)
    return Ether(src=MAC_A, dst=MAC_B, type=ethertype)


def hop_by_hop(length, nh=None):
    header = IPv6ExtHdrHopByHop(options=[PadN(optdata=bytes(length - 4))])
    if nh is not None:
        header.nh = nh
    return header


def dest_opts(length, nh=None):
    header = IPv6ExtHdrDestOpt(options=[PadN(optdata=bytes(length - 4))])
    if nh is not None:
        header.nh = nh
    return header


def atomic_fragment(nh=None):
    header = IPv6ExtHdrFragment(offset=0, m=0, id=0x1234)
    if nh is not None:
        header.nh = nh
    return header


def ipv4(src="10.0.0.1", dst="10.0.1.1", **fields):
    fields.setdefault("id", 1)
    fields.setdefault("ttl", 64)
    return IP(src=src, dst=dst, **fields)


def ipv6(src="2001:db8::1", dst="2001:db8::2", **fields):
    fields.setdefault("hlim", 64)
    return IPv6(src=src, dst=dst, **fields)


class TcpFlow:
    """One direction of a TCP connection with its own sequence space."""

    def __init__(self, src, dst, sport, dport, seq, v6=False, port=0):
        self.src = src
        self.dst = dst
        self.sport = sport
        self.dport = dport
        self.seq = seq
        self.v6 = v6
        self.port = port

    def segment(self, payload, seq=None, flags="PA", advance=True, note=""):
        seq = self.seq if seq is None else seq
        network = ipv6(self.src, self.dst) if self.v6 else ipv4(self.src, self.dst)
        packet = ether() / network / TCP(
            sport=self.sport, dport=self.dport, seq=seq, ack=1, flags=flags,
            window=8192) / Raw(payload)
        if advance:
            self.seq = (seq + len(payload) + ("S" in flags)) & 0xFFFFFFFF
        return Frame(pad(packet), port=self.port, note=note, expect="tcp")

    def truncated(self, note=""):
        """A segment cut inside its TCP options, with the IP length set to the cut."""
        network = ipv6(self.src, self.dst) if self.v6 else ipv4(self.src, self.dst)
        packet = ether() / network / TCP(sport=self.sport, dport=self.dport, seq=self.seq,
                                         flags="PA", options=[("NOP", None)] * 40) / b"ignored"
        length = 14 + (40 if self.v6 else 20) + 30
        if self.v6:
            packet[IPv6].plen = length - 14 - 40
        else:
            packet[IP].len = length - 14
            del packet[IP].chksum
        data = bytes(packet)[:length]
        return Frame(pad(data), port=self.port, note=note, expect="truncated")


def random_bytes(rng, count, alphabet=None):
    if alphabet is None:
        return bytes(rng.getrandbits(8) for _ in range(count))
    return bytes(rng.choice(alphabet) for _ in range(count))


def tcp_payload_room(frame_len, v6=False):
    return frame_len - 14 - (40 if v6 else 20) - 20


# Header cases

def header_cases():
    frames = []
    body = b"mangalia header case payload 0123456789"

    def add(packet, note, port=0):
        expect = "tcp" if TCP in packet else "udp"
        frames.append(Frame(pad(packet), port=port, note=note, expect=expect))

    add(ether() / ipv4() / TCP(sport=1024, dport=80, seq=100, flags="PA") / body, "ipv4 tcp")
    add(ether() / ipv4() / UDP(sport=5353, dport=53) / body, "ipv4 udp", port=1)
    add(ether() / Dot1Q(vlan=10) / ipv4() / TCP(sport=1025, dport=80, seq=200) / body,
        "vlan 8100 ipv4 tcp", port=2)
    add(ether(0x88A8) / Dot1AD(vlan=20) / Dot1Q(vlan=30) / ipv4() / UDP(sport=4000, dport=4001) / body,
        "vlan 88a8 8100 ipv4 udp", port=3)
    add(ether() / Dot1Q(vlan=40) / Dot1Q(vlan=41) / ipv6() / TCP(sport=1026, dport=443, seq=300) / body,
        "vlan 8100 8100 ipv6 tcp")
    add(ether(0x88A8) / Dot1AD(vlan=50) / ipv6() / UDP(sport=4002, dport=4003) / body,
        "vlan 88a8 ipv6 udp")

    # IPv4 options of 4 to 40 bytes
    for words in (1, 2, 5, 10):
        option = IPOption(b"\x07" + bytes([words * 4 - 1, 4]) + bytes(words * 4 - 3))
        add(ether() / ipv4(options=[option]) / TCP(sport=2000 + words, dport=80, seq=400) / body,
            f"ipv4 options {words * 4} bytes")
    add(ether() / ipv4(options=[IPOption(b"\x01" * 8)]) / UDP(sport=2100, dport=53) / body,
        "ipv4 nop options udp")

    # IPv6 extension chains of zero to four headers
    chains = [
        [],
        [hop_by_hop(8)],
        [hop_by_hop(8), IPv6ExtHdrRouting()],
        [hop_by_hop(16), IPv6ExtHdrRouting(), dest_opts(8)],
        [hop_by_hop(8), IPv6ExtHdrRouting(), dest_opts(24), atomic_fragment()],
        [dest_opts(8), IPv6ExtHdrRouting(), dest_opts(8)],
    ]
    for index, chain in enumerate(chains):
        for l4 in ("tcp", "udp"):
            packet = ether() / ipv6()
            for header in chain:
                packet = packet / header.copy()
            if l4 == "tcp":
                packet = packet / TCP(sport=3000 + index, dport=8080, seq=500 + index) / body
            else:
                packet = packet / UDP(sport=3100 + index, dport=5000) / body
            add(packet, f"ipv6 {len(chain)} extension headers {l4}")

    # TCP options
    tcp_options = [
        [("MSS", 1460)],
        [("MSS", 1460), ("SAckOK", b""), ("Timestamp", (1, 2)), ("NOP", None), ("WScale", 7)],
        [("NOP", None), ("NOP", None), ("Timestamp", (3, 4)),
         ("SAck", (100, 200, 300, 400, 500, 600))],
        [("NOP", None)] * 40,
    ]
    for index, options in enumerate(tcp_options):
        add(ether() / ipv4() / TCP(sport=3500 + index, dport=80, seq=600, options=options) / body,
            f"tcp options set {index}")
        add(ether() / ipv6() / TCP(sport=3600 + index, dport=80, seq=700, options=options) / body,
            f"ipv6 tcp options set {index}")

    # Flags, empty payloads and Ethernet padding
    for index, flags in enumerate(("S", "SA", "A", "FA", "R", "PAU", "")):
        add(ether() / ipv4() / TCP(sport=3700 + index, dport=22, seq=800, flags=flags),
            f"tcp flags '{flags}' no payload")
    add(ether() / ipv4() / UDP(sport=3800, dport=53) / b"ab", "udp two bytes padded")
    add(ether() / ipv4() / UDP(sport=3801, dport=53), "udp empty padded")
    add(ether() / ipv4() / TCP(sport=3802, dport=80, seq=900) / b"x", "tcp one byte padded")

    # Maximum sizes
    jumbo_room = MAX_FRAME - 14 - 20 - 20
    jumbo = bytes((i * 7 + 3) & 0xFF for i in range(jumbo_room))
    add(ether() / ipv4() / TCP(sport=3900, dport=80, seq=1000) / jumbo, "tcp 9212-byte frame, the largest")
    add(ether() / ipv4() / TCP(sport=3901, dport=80, seq=2000) / jumbo[:1460], "tcp 1514-byte frame")
    return frames


# Truncated headers. A frame cut short with its IP length left whole is a bad length,
# so the IP length is set to the cut frame wherever the cut lies past the IP header.

def truncated_cases():
    frames = []
    body = bytes(range(64))

    def cut(packet, length, note, expect, fix_ip_length=True):
        packet = packet.copy()
        whole = len(bytes(packet))
        if fix_ip_length and IP in packet:
            offset = whole - len(bytes(packet[IP]))
            packet[IP].len = length - offset
            del packet[IP].chksum
        if fix_ip_length and IPv6 in packet:
            offset = whole - len(bytes(packet[IPv6]))
            packet[IPv6].plen = length - offset - 40
        data = bytes(packet)[:length]
        assert len(data) == length
        frames.append(Frame(data, note=note, expect=expect))

    options40 = [IPOption(b"\x07" + bytes([39, 4]) + bytes(37))]
    tcp_options40 = [("NOP", None)] * 40
    tagged = ether() / Dot1Q(vlan=1) / Dot1Q(vlan=2)
    cut(tagged / ipv4(options=options40) / TCP(sport=1, dport=2) / body, 70,
        "cut inside ipv4 options", "truncated", fix_ip_length=False)
    cut(tagged / ipv6() / TCP(sport=1, dport=2) / body, 60,
        "cut inside ipv6 header", "truncated", fix_ip_length=False)
    cut(ether() / ipv4(options=options40) / TCP(sport=1, dport=2, options=tcp_options40) / body,
        110, "cut inside tcp options", "truncated")
    cut(ether() / ipv4(options=options40) / TCP(sport=1, dport=2, options=tcp_options40) / body,
        110, "cut inside tcp options, ip length whole", "bad_length", fix_ip_length=False)
    cut(ether() / ipv4(options=options40) / TCP(sport=1, dport=2, options=tcp_options40) / body,
        80, "cut inside tcp fixed header", "truncated")
    cut(ether() / ipv6() / hop_by_hop(8) / TCP(sport=1, dport=2) / body, 60,
        "cut inside the first 8 bytes of hop-by-hop", "truncated")
    cut(ether() / ipv6() / hop_by_hop(64) / TCP(sport=1, dport=2) / body, 100,
        "cut inside hop-by-hop header", "truncated")
    cut(ether() / ipv6() / hop_by_hop(64) / TCP(sport=1, dport=2) / body, 100,
        "cut inside hop-by-hop header, ip length whole", "bad_length", fix_ip_length=False)
    cut(ether() / ipv6() / hop_by_hop(8) / TCP(sport=1, dport=2) / body, 70,
        "cut inside tcp header", "truncated")
    cut(ether() / ipv6() / hop_by_hop(8) / dest_opts(8) / UDP(sport=1, dport=2) / body, 74,
        "cut inside udp header", "truncated")
    cut(ether() / ipv4(options=options40) / UDP(sport=1, dport=2) / body, 78,
        "cut inside udp header ipv4", "truncated")
    cut(ether() / ipv6() / hop_by_hop(8) / TCP(sport=1, dport=2, options=[("MSS", 1460)] * 10) / body,
        90, "cut inside ipv6 tcp options", "truncated")
    cut(ether() / ipv4() / TCP(sport=1, dport=2) / body, 60,
        "cut inside tcp payload, ip length whole", "bad_length", fix_ip_length=False)
    return frames


def bad_length_cases():
    frames = []
    body = bytes(range(48))

    def add(packet, note, expect="bad_length"):
        frames.append(Frame(pad(packet), note=note, expect=expect))

    tcp = TCP(sport=1111, dport=80, seq=10, flags="PA")
    add(ether() / ipv4(len=1000) / tcp / body, "ipv4 total length past frame")
    add(ether() / ipv4(len=30) / tcp / body, "ipv4 total length below headers")
    add(ether() / ipv4(len=16) / tcp / body, "ipv4 total length below ihl")
    add(ether() / ipv4(ihl=4) / tcp / body, "ipv4 ihl 4")
    add(ether() / ipv4(ihl=0) / tcp / body, "ipv4 ihl 0")
    add(ether() / ipv4() / TCP(sport=1111, dport=80, dataofs=4) / body, "tcp data offset 4")
    add(ether() / ipv4() / TCP(sport=1111, dport=80, dataofs=0) / body, "tcp data offset 0")
    add(ether() / ipv4() / TCP(sport=1111, dport=80, dataofs=15) / bytes(12),
        "tcp data offset past frame", "truncated")
    frames.append(Frame(bytes(ether() / ipv4() / TCP(sport=1111, dport=80, dataofs=15) / bytes(12))
                        + bytes(40), note="tcp data offset past ip end, inside padding",
                        expect="bad_length"))
    add(ether() / ipv4() / UDP(sport=2222, dport=53, len=200) / body, "udp length past ip end")
    add(ether() / ipv4() / UDP(sport=2222, dport=53, len=4) / body, "udp length below 8")
    add(ether() / ipv4() / UDP(sport=2222, dport=53, len=20) / body, "udp length short of ip end")
    add(ether() / ipv6(plen=900) / tcp / body, "ipv6 payload length past frame")
    add(ether() / ipv6(plen=10) / tcp / body, "ipv6 payload length below tcp header")
    add(ether() / ipv6() / UDP(sport=2222, dport=53, len=300) / body, "ipv6 udp length past ip end")
    return frames


def too_deep_cases():
    frames = []
    body = b"deep chain payload"

    def add(packet, note, expect="too_deep"):
        frames.append(Frame(pad(packet), note=note, expect=expect))

    add(ether(0x88A8) / Dot1AD(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) / ipv4() /
        TCP(sport=1, dport=2) / body, "three vlan tags")
    add(ether() / Dot1Q(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) / ipv4() /
        UDP(sport=1, dport=2) / body, "three 8100 tags")
    add(ether() / ipv6() / hop_by_hop(8) / dest_opts(8) / IPv6ExtHdrRouting() / dest_opts(8) /
        atomic_fragment() / TCP(sport=1, dport=2) / body, "five ipv6 extension headers")
    add(ether() / ipv6() / hop_by_hop(8) / dest_opts(8) / IPv6ExtHdrRouting() / dest_opts(8) /
        dest_opts(8) / UDP(sport=1, dport=2) / body, "five ipv6 extension headers udp")

    # Header ends at 254 and at 258 bytes, either side of the parse window
    add(ether() / ipv6() / hop_by_hop(160) / TCP(sport=1, dport=2, options=[("NOP", None)] * 20) / body,
        "l4 header ends at byte 254", "tcp")
    add(ether() / ipv6() / hop_by_hop(184) / TCP(sport=1, dport=2) / body,
        "l4 header ends at byte 258")
    add(ether() / ipv6() / hop_by_hop(200) / UDP(sport=1, dport=2) / body,
        "udp header ends at byte 262")
    short = ether() / ipv6(plen=46) / hop_by_hop(256) / TCP(sport=1, dport=2)
    frames.append(Frame(bytes(short)[:100], note="hop-by-hop past byte 256 in a short frame",
                        expect="too_deep"))
    return frames


def fragment_cases():
    frames = []
    body = bytes(range(96))

    def add(packet, note, expect="fragment"):
        frames.append(Frame(pad(packet), note=note, expect=expect))

    add(ether() / ipv4(flags="MF", frag=0, id=77) / TCP(sport=1, dport=2) / body,
        "ipv4 first fragment")
    add(ether() / ipv4(flags="MF", frag=16, id=77, proto=6) / body, "ipv4 middle fragment")
    add(ether() / ipv4(flags=0, frag=32, id=77, proto=6) / body, "ipv4 last fragment")
    add(ether() / ipv4(flags="DF") / TCP(sport=1, dport=2) / body, "ipv4 dont-fragment set", "tcp")
    add(ether() / ipv6() / IPv6ExtHdrFragment(offset=0, m=1, id=9) / UDP(sport=1, dport=2) / body,
        "ipv6 first fragment")
    add(ether() / ipv6() / IPv6ExtHdrFragment(offset=8, m=0, id=9, nh=17) / body,
        "ipv6 last fragment")
    add(ether() / ipv6() / hop_by_hop(8) / IPv6ExtHdrFragment(offset=4, m=1, id=10, nh=6) / body,
        "ipv6 middle fragment after hop-by-hop")
    add(ether() / ipv6() / atomic_fragment() / TCP(sport=1, dport=2) / body,
        "ipv6 atomic fragment", "tcp")
    return frames


def non_l4_cases():
    frames = []

    def add(packet, note, expect="not_ip"):
        frames.append(Frame(pad(packet), note=note, expect=expect))

    add(ether() / ARP(op=1, psrc="10.0.0.1", pdst="10.0.0.2", hwsrc=MAC_A), "arp request")
    add(ether() / Dot1Q(vlan=5) / ARP(op=2, psrc="10.0.0.2", pdst="10.0.0.1", hwsrc=MAC_B),
        "vlan arp reply")
    add(Ether(src=MAC_A, dst=MAC_B, type=0x88CC) / bytes(46), "lldp ethertype")
    add(Ether(src=MAC_A, dst=MAC_B, type=0x8847) / bytes(46), "mpls ethertype")
    add(Ether(src=MAC_A, dst=MAC_B, type=46) / LLC(dsap=0x42, ssap=0x42, ctrl=3) / bytes(43),
        "802.3 llc frame")
    add(ether() / ipv4() / ICMP(type=8, id=1, seq=1) / b"ping payload", "icmp echo", "not_l4")
    add(ether() / ipv6() / ICMPv6EchoRequest(id=1, seq=1, data=b"ping6"), "icmpv6 echo", "not_l4")
    add(ether() / ipv4(proto=47) / bytes(24), "ipv4 gre", "not_l4")
    add(ether() / ipv4(proto=132) / bytes(24), "ipv4 sctp", "not_l4")
    add(ether() / ipv6(nh=59) / bytes(8), "ipv6 no next header", "not_l4")
    add(ether() / ipv6() / hop_by_hop(8, nh=58) / ICMPv6EchoRequest(id=2, seq=2), "ipv6 hbh icmpv6", "not_l4")
    add(ether(0x0800) / ipv6() / UDP(sport=1, dport=2) / b"version 6 in ipv4", "ipv4 ethertype version 6")
    add(ether(0x86DD) / ipv4() / UDP(sport=1, dport=2) / bytes(40), "ipv6 ethertype version 4")
    add(ether() / ipv4(proto=51) / bytes(24), "ipv4 ah", "not_l4")
    return frames


# Signature corner cases

CORNER_SIGNATURES = [
    # id, bytes, rule fields, note
    (1, b"SPLITSIG", "", "split inside a chunk"),
    (2, b"Zq#", "", "three bytes split across segments"),
    (3, b"aaaa", "action=pass prio=1 stat=1", "self-overlapping run"),
    (4, b"abcab", "stat=3", "self-overlapping period 3"),
    (5, b"XYXYXYXYXY", "", "self-overlapping period 2"),
    (6, b"!", "offset=0 depth=4", "one byte, first four payload bytes only"),
    (7, b"~#", "proto=udp", "two bytes, UDP only"),
    (8, b"%&@", "action=drop prio=2 stat=2", "three bytes"),
    (9, b"RETRANSMIT", "action=drop prio=3", "retransmission probe"),
    (10, b"GAPFILLER", "action=drop-flow prio=4", "resend probe"),
    (11, b"B" * 128, "", "longest periodic"),
    (12, b"abcd", "groups=0x1", "one chunk, port group 0"),
    (13, b"bcd", "", "suffix of a chunk"),
    (14, b"abc", "", "prefix of a chunk"),
]
CORNER_PORT_RANGES = [(0, 80, 80)]

# Long signatures that random IMIX payloads do not hold
SPARSE_SIGNATURES = [
    (1, b"mangalia-probe-1", "", "sixteen bytes"),
    (2, b"\x00\x01\x02\x03\x04\x05\x06\x07\x08", "action=drop", "nine bytes"),
    (3, b"GET /evil", "action=alert prio=2", "text"),
]

FILLER = b"....----____::::"


def filler(rng, count):
    return bytes(rng.choice(FILLER) for _ in range(count))


def split_chunk_cases():
    rng = random.Random(11)
    frames = []
    signature = b"SPLITSIG"
    flows = []
    for index in range(8):
        flows.append(TcpFlow(f"10.1.0.{index + 1}", "10.1.1.1", 40000 + index, 80,
                             seq=1000 * (index + 1), port=index % 4))

    # Every cut of the signature and every stream alignment, interleaving flows so
    # consecutive segments of one flow can land on different engines
    for cut_at in range(1, len(signature)):
        for lead in range(4):
            flow = flows[(cut_at + lead) % len(flows)]
            first = filler(rng, 20 + lead) + signature[:cut_at]
            second = signature[cut_at:] + filler(rng, 17)
            frames.append(flow.segment(first, note=f"cut {cut_at} lead {lead} first"))
            other = flows[(cut_at + lead + 3) % len(flows)]
            frames.append(other.segment(filler(rng, 9), note="other flow between"))
            frames.append(flow.segment(second, note=f"cut {cut_at} lead {lead} second"))

    # Three-byte signature cut 1+2 and 2+1
    flow = flows[0]
    frames.append(flow.segment(filler(rng, 13) + b"Z", note="Zq# cut 1"))
    frames.append(flow.segment(b"q#" + filler(rng, 8), note="Zq# cut 1 second"))
    frames.append(flow.segment(filler(rng, 14) + b"Zq", note="Zq# cut 2"))
    frames.append(flow.segment(b"#" + filler(rng, 8), note="Zq# cut 2 second"))

    # Same cut on UDP, which carries nothing across packets
    frames.append(Frame(pad(ether() / ipv4("10.1.0.99", "10.1.1.1") /
                            UDP(sport=5000, dport=5001) / (filler(rng, 21) + signature[:3])), expect="udp"))
    frames.append(Frame(pad(ether() / ipv4("10.1.0.99", "10.1.1.1") /
                            UDP(sport=5000, dport=5001) / (signature[3:] + filler(rng, 5))), expect="udp"))
    return frames


def overlap_cases():
    frames = []
    flow = TcpFlow("10.2.0.1", "10.2.1.1", 41000, 80, seq=5000)
    for payload in (b"a" * 7, b"a" * 64, b"abcabcabcab", b"XYXYXYXYXYXYXYXYXY", b"B" * 300,
                    b"abcd" * 8, b"abcdbcdabc", b"aaaabcd"):
        frames.append(flow.segment(payload, note=f"overlap {payload[:12]!r}"))
    flow = TcpFlow("10.2.0.2", "10.2.1.1", 41001, 80, seq=9000)
    frames.append(flow.segment(b"B" * 100, note="periodic run first"))
    frames.append(flow.segment(b"B" * 100, note="periodic run across segments"))
    return frames


def short_signature_cases():
    rng = random.Random(13)
    frames = []
    flow_index = 0
    for signature in (b"!", b"~#", b"%&@"):
        for length in range(len(signature), len(signature) + 9):
            for place in ("start", "end"):
                room = length - len(signature)
                body = filler(rng, room)
                payload = signature + body if place == "start" else body + signature
                packet = ether() / ipv4(f"10.3.0.{flow_index % 250 + 1}", "10.3.1.1") / UDP(
                    sport=42000 + flow_index, dport=53) / payload
                frames.append(Frame(pad(packet), note=f"{signature!r} {place} length {length}",
                                    expect="udp"))
                flow_index += 1
    flow = TcpFlow("10.3.0.254", "10.3.1.1", 42999, 80, seq=100)
    frames.append(flow.segment(b"!~#%&@!", note="all short at once"))
    frames.append(flow.segment(b"!", note="one-byte payload"))
    return frames


def retransmit_cases():
    rng = random.Random(17)
    frames = []
    flow = TcpFlow("10.4.0.1", "10.4.1.1", 43000, 80, seq=0xFFFFFFC0)
    base = flow.seq
    first = filler(rng, 30) + b"RETRA"
    frames.append(flow.segment(first, note="first part"))
    frames.append(flow.segment(b"NSMIT" + filler(rng, 20), note="in order, completes signature"))
    frames.append(flow.segment(filler(rng, 30) + b"RETRA", seq=base, advance=False,
                               note="whole retransmission with other bytes"))
    frames.append(flow.segment(b"NSMIT" + filler(rng, 11), note="in order after retransmission"))
    frames.append(flow.segment(filler(rng, 14) + b"RETRANSMIT", seq=base + 20, advance=False,
                               note="retransmission holding the signature"))
    frames.append(flow.segment(filler(rng, 6) + b"RETR", note="next in order across wrap"))
    overlap_seq = flow.seq - 2
    flow.seq = overlap_seq
    frames.append(flow.segment(b"TR" + b"ANSMIT" + filler(rng, 9), note="overlap past expected"))
    return frames


def resend_cases():
    rng = random.Random(19)
    frames = []
    flow = TcpFlow("10.5.0.1", "10.5.1.1", 44000, 80, seq=70000)
    one = filler(rng, 25) + b"GAPF"
    two = b"ILLER" + filler(rng, 25)
    three = filler(rng, 25) + b"GAP"
    four = b"FILLER" + filler(rng, 10)
    seq_one = flow.seq
    seq_two = seq_one + len(one)
    seq_three = seq_two + len(two)
    seq_four = seq_three + len(three)
    frames.append(flow.segment(one, seq=seq_one, note="segment one"))
    frames.append(flow.segment(three, seq=seq_three, note="segment three, two was lost"))
    frames.append(flow.segment(two, seq=seq_two, note="segment two resent"))
    frames.append(flow.segment(four, seq=seq_four, note="segment four in order after three"))
    return frames


def mac_error_cases():
    frames = []
    flow = TcpFlow("10.6.0.1", "10.6.1.1", 45000, 80, seq=1, port=1)
    frames.append(flow.segment(b"......SPLI", note="before the error"))
    bad = flow.segment(b"TSIG......", note="mac error in mid-stream")
    bad.mac_error = True
    bad.expect = "mac_error"
    frames.append(bad)
    frames.append(flow.segment(b"TSIG......", note="resent after the error"))
    udp = Frame(pad(ether() / ipv4("10.6.0.2", "10.6.1.1") / UDP(sport=1, dport=2) / b"!!!!"),
                port=2, mac_error=True, note="udp with mac error", expect="mac_error")
    frames.append(udp)
    runt = ether() / ipv4("10.6.0.3", "10.6.1.1") / UDP(sport=1, dport=2) / bytes(17)
    frames.append(Frame(bytes(runt), port=3, mac_error=True, note="59-byte runt, flagged by the MAC",
                        expect="mac_error"))
    frames.append(flow.segment(b"......", note="flow goes on"))
    return frames


# Flow tracker cases

FLOW_SIGNATURES = CORNER_SIGNATURES + [
    (15, b"\x00\x00\x00\x01", "action=drop prio=5", "zeros then one, against invented carry"),
    (16, b"EVILCODE", "action=drop prio=5", "drop signature split across segments"),
    (17, b"KILLFLOW", "action=drop-flow prio=6", "drop-flow signature"),
]

# Payload of a 64-byte frame (60 bytes on the stream) over IPv4 and TCP
MIN_TCP_PAYLOAD = MIN_FRAME - 14 - 20 - 20


def other_flows(rng, count, base, note="other flow"):
    frames = []
    for index in range(count):
        flow = TcpFlow(f"10.{base}.{index >> 8}.{index & 0xFF}", "10.99.0.1", 30000 + index, 80,
                       seq=rng.getrandbits(32), port=index % 4)
        frames.append(flow.segment(filler(rng, 20), note=note))
    return frames


def new_syn_flows(count, base):
    frames = []
    for index in range(count):
        src = f"10.{base + (index >> 12)}.{(index >> 8) & 0xF}.{index & 0xFF}"
        packet = ether() / ipv4(src, "192.0.2.9") / TCP(
            sport=2048 + (index & 0x3FFF), dport=443, seq=index * 7919, flags="S") / bytes(6)
        frames.append(Frame(packet, port=index % 4, expect="tcp", note="fill flow"))
    return frames


def flow_tcp_cases():
    rng = random.Random(31)
    frames = []
    flow = TcpFlow("10.20.0.1", "10.20.1.1", 46000, 80, seq=0x7FFFFFF0, port=1)
    frames.append(flow.segment(b"", flags="S", note="syn"))
    frames.append(flow.segment(filler(rng, 12) + b"EVIL", note="in order after syn"))
    after_gap = (flow.seq + 100) & 0xFFFFFFFF
    frames.append(flow.segment(b"CODE" + filler(rng, 12), seq=after_gap, note="gap, no carry"))
    start = flow.seq
    frames.append(flow.segment(filler(rng, 20), seq=start - 30, advance=False,
                               note="wholly old with other bytes"))
    frames.append(flow.segment(b"CODE" + filler(rng, 8), seq=start - 12, advance=False,
                               note="retransmission ending at the expected number"))
    overlap_start = (start - 6) & 0xFFFFFFFF
    flow.seq = overlap_start
    frames.append(flow.segment(filler(rng, 14) + b"EVIL", note="overlap past expected"))
    frames.append(flow.segment(b"CODE" + filler(rng, 10), note="in order, completes the drop"))
    frames.append(flow.segment(filler(rng, 12) + b"SPLI", note="in order"))
    frames.append(flow.truncated(note="truncated inside tcp options, never reaches the flow"))
    frames.append(flow.segment(b"TSIG" + filler(rng, 10), note="in order across the truncated frame"))
    frames.append(flow.segment(filler(rng, 12) + b"SPLI", note="in order before a second syn"))
    frames.append(flow.segment(b"", flags="S", seq=0x1000, note="syn again restarts the flow"))
    frames.append(flow.segment(b"TSIG" + filler(rng, 10), note="first after the syn, no carry"))

    v6 = TcpFlow("2001:db8:20::1", "2001:db8:20::2", 46001, 8080, seq=5, v6=True, port=2)
    frames.append(v6.segment(filler(rng, 30) + b"SPLIT", note="ipv6 first"))
    frames.append(v6.truncated(note="ipv6 truncated inside tcp options"))
    frames.append(v6.segment(b"SIG" + filler(rng, 5), note="ipv6 in order, completes"))
    return frames


def flow_back_to_back_cases():
    rng = random.Random(37)
    frames = []

    # Two packets of a new flow back to back; the second needs the first's record
    for index in range(8):
        flow = TcpFlow(f"10.21.0.{index + 1}", "10.21.1.1", 47000 + index, 80,
                       seq=rng.getrandbits(32), port=index % 4)
        cut = index % 6 + 1
        first = filler(rng, MIN_TCP_PAYLOAD - cut) + b"SPLITSIG"[:cut]
        second = b"SPLITSIG"[cut:] + filler(rng, MIN_TCP_PAYLOAD - (8 - cut))
        frames.append(flow.segment(first, note=f"new flow {index} first"))
        frames.append(flow.segment(second, note=f"new flow {index} second, right behind"))

    # One flow of minimum-size packets back to back, a signature across every other pair
    flow = TcpFlow("10.21.2.1", "10.21.3.1", 47100, 80, seq=0xFFFFFF00, port=3)
    for pair in range(24):
        cut = pair % 6 + 1
        if pair % 2 == 0:
            first = filler(rng, MIN_TCP_PAYLOAD - cut) + b"SPLITSIG"[:cut]
            second = b"SPLITSIG"[cut:] + filler(rng, MIN_TCP_PAYLOAD - (8 - cut))
        else:
            first = filler(rng, MIN_TCP_PAYLOAD)
            second = filler(rng, MIN_TCP_PAYLOAD)
        frames.append(flow.segment(first, note=f"burst pair {pair} first"))
        frames.append(flow.segment(second, note=f"burst pair {pair} second"))
    return frames


def flow_eight_flow_cases(min_steps=40, mixed_steps=40):
    # Minimum-size packets at line rate first, then every step one size from 64 to 9,216
    # bytes for all eight flows, so each flow takes exactly an eighth of the line
    rng = random.Random(41)
    flows = [TcpFlow(f"10.22.0.{index + 1}", "10.22.1.1", 48000 + index, 80,
                     seq=rng.getrandbits(32), port=index % 4) for index in range(8)]
    sizes = [64] * min_steps + [64, 9216] * 4
    sizes += [rng.randint(65, 9215) for _ in range(mixed_steps - 8)]
    pending = [b""] * len(flows)
    frames = []
    for step, size in enumerate(sizes):
        room = tcp_payload_room(size - 4)
        for index, flow in enumerate(flows):
            payload = pending[index]
            pending[index] = b""
            if step % 5 == index % 5 and step + 1 < len(sizes):
                cut = (step + index) % 7 + 1
                tail = b"SPLITSIG"[:cut]
                pending[index] = b"SPLITSIG"[cut:]
            else:
                tail = b""
            body = filler(rng, room - len(payload) - len(tail))
            frames.append(flow.segment(payload + body + tail, note=f"step {step} size {size}"))
    return frames


def flow_twelve_jumbo_cases(rounds=8):
    rng = random.Random(83)
    flows = [TcpFlow(f"10.43.0.{index + 1}", "10.43.1.1", 59000 + index, 80,
                     seq=rng.getrandbits(32), port=index % 4) for index in range(12)]
    room = tcp_payload_room(MAX_FRAME)
    frames = []
    for step in range(rounds):
        for index, flow in enumerate(flows):
            cut = (step + index) % 7 + 1
            previous_cut = (step - 1 + index) % 7 + 1
            head = b"SPLITSIG"[previous_cut:] if step > 0 else b""
            tail = b"SPLITSIG"[:cut] if step + 1 < rounds else b""
            body = filler(rng, room - len(head) - len(tail))
            frames.append(flow.segment(head + body + tail, note=f"flow {index} jumbo {step}"))
    return frames


def flow_drop_flow_cases():
    rng = random.Random(43)
    frames = []
    bystander = TcpFlow("10.23.0.9", "10.23.1.1", 49009, 80, seq=300, port=2)

    # Drop-flow verdict, the next packet right behind it, then a zero-payload segment
    flow = TcpFlow("10.23.0.1", "10.23.1.1", 49001, 80, seq=1000, port=0)
    frames.append(flow.segment(filler(rng, 20), note="before the verdict"))
    frames.append(flow.segment(filler(rng, 6) + b"KILLFLOW" + filler(rng, 6), note="drop-flow verdict"))
    frames.append(flow.segment(filler(rng, MIN_TCP_PAYLOAD), note="right behind the drop-flow packet"))
    frames.append(flow.segment(b"", flags="A", note="zero payload behind it"))
    frames.append(bystander.segment(filler(rng, 20), note="other flow passes"))

    # The same with the signature split across two minimum-size segments
    flow = TcpFlow("10.23.0.2", "10.23.1.1", 49002, 80, seq=2000, port=1)
    frames.append(flow.segment(filler(rng, 2) + b"KILL", note="split drop-flow first half"))
    frames.append(flow.segment(b"FLOW" + filler(rng, 2), note="second half, drop-flow verdict"))
    frames.append(flow.segment(filler(rng, MIN_TCP_PAYLOAD), note="right behind"))
    frames.append(flow.segment(b"", flags="A", note="zero payload behind it"))
    frames.append(bystander.segment(filler(rng, 20), note="other flow passes"))

    # UDP flow: drop-flow holds without sequence numbers
    for index, payload in enumerate((b"..KILLFLOW..", b"after", b"")):
        frames.append(Frame(pad(ether() / ipv4("10.23.0.3", "10.23.1.1") /
                                UDP(sport=49003, dport=53) / payload),
                            port=3, note=f"udp drop-flow {index}", expect="udp"))
    frames.extend(other_flows(rng, 40, 24))
    frames.append(flow.segment(filler(rng, 10), note="long after the flag"))
    return frames


def flow_dropped_range_cases():
    rng = random.Random(47)
    frames = []
    flow = TcpFlow("10.25.0.1", "10.25.1.1", 50001, 80, seq=0xFFFFFFF8, port=1)
    frames.append(flow.segment(filler(rng, 20) + b"EVIL", note="ends in the first half"))
    seq_two = flow.seq
    two = b"CODE" + filler(rng, 20)
    frames.append(flow.segment(two, note="in order, dropped for EVILCODE"))
    frames.append(flow.segment(two, seq=seq_two, advance=False,
                               note="resend right behind, before the verdict"))
    frames.extend(other_flows(rng, 40, 26))
    frames.append(flow.segment(two, seq=seq_two, advance=False, note="resend after the verdict"))
    frames.append(flow.segment(b"PART" + two[4:], seq=seq_two, advance=False,
                               note="resend with other bytes"))
    seq_three = flow.seq
    frames.append(flow.segment(filler(rng, 16), note="later in order, passes"))
    flow.seq = (seq_two + 20) & 0xFFFFFFFF
    frames.append(flow.segment(filler(rng, 30), note="overlap into the dropped range"))
    frames.append(flow.segment(filler(rng, 10), note="in order after the overlap"))
    frames.append(flow.segment(filler(rng, 8), seq=seq_three, advance=False,
                               note="old, clear of the dropped range"))
    return frames


def flow_mac_error_cases():
    rng = random.Random(53)
    frames = []
    flow = TcpFlow("10.27.0.1", "10.27.1.1", 51001, 80, seq=12345, port=2)
    frames.append(flow.segment(filler(rng, 20), note="start"))
    frames.append(flow.segment(filler(rng, 10) + b"SPLI", note="ends in the first half"))
    good_seq = flow.seq
    bad = flow.segment(b"TSIG" + filler(rng, 10), seq=(good_seq + (1 << 30)) & 0xFFFFFFFF,
                       advance=False, note="mac error with a corrupted sequence number")
    bad.mac_error = True
    bad.expect = "mac_error"
    frames.append(bad)
    frames.append(flow.segment(b"TSIG" + filler(rng, 10), note="good resend, completes the split"))
    frames.append(flow.segment(filler(rng, 10) + b"EVI", note="split drop signature"))
    frames.append(flow.segment(b"LCODE" + filler(rng, 10), note="completes it"))
    frames.append(flow.segment(filler(rng, 12), note="goes on"))
    return frames


def flow_syn_carry_cases():
    frames = []

    # SYN, then a first segment that starts with the signature's last byte
    flow = TcpFlow("10.28.0.1", "10.28.1.1", 52001, 80, seq=777, port=0)
    frames.append(flow.segment(b"", flags="S", note="syn"))
    frames.append(flow.segment(b"\x01" + b"." * 11, note="first data starts with 01"))

    # A 1-byte first segment leaves one valid carry byte
    flow = TcpFlow("10.28.0.2", "10.28.1.1", 52002, 80, seq=888, port=1)
    frames.append(flow.segment(b"\x00", note="1-byte first segment"))
    frames.append(flow.segment(b"\x00\x01" + b"." * 10, note="00 00 01 in the stream, no match"))

    # Three 1-byte segments make three valid bytes, so this one matches
    flow = TcpFlow("10.28.0.3", "10.28.1.1", 52003, 80, seq=999, port=2)
    frames.append(flow.segment(b"\x00", note="1 byte"))
    frames.append(flow.segment(b"\x00", note="1 byte"))
    frames.append(flow.segment(b"\x00\x01" + b"." * 6, note="00 00 00 01 across three segments"))

    # SYN then the whole signature in the first data segment
    flow = TcpFlow("10.28.0.4", "10.28.1.1", 52004, 80, seq=111, port=3)
    frames.append(flow.segment(b"", flags="S", note="syn"))
    frames.append(flow.segment(b"\x00\x00\x00\x01" + b"." * 8, note="whole signature after syn"))

    # A new flow with no SYN whose first payload starts with 01
    flow = TcpFlow("10.28.0.5", "10.28.1.1", 52005, 80, seq=222, port=0)
    frames.append(flow.segment(b"\x01" + b"." * 11, note="first packet starts with 01"))
    frames.append(flow.segment(b"\x00\x00" + b"." * 4, note="short second"))
    frames.append(flow.segment(b"\x00\x01" + b"." * 4, note="no three zeros before 01"))
    return frames


def split_then_fill_cases(flow, first, fill_count, rng):
    frames = [flow.segment(filler(rng, 16) + first, note="ends in the first half")]
    frames.extend(new_syn_flows(fill_count, 64))
    return frames


def flow_evict_cases():
    rng = random.Random(59)
    flow = TcpFlow("10.29.0.1", "10.29.1.1", 53001, 80, seq=4242, port=1)
    frames = split_then_fill_cases(flow, b"SPLI", 5000, rng)
    frames.append(flow.segment(b"TSIG" + filler(rng, 10), note="after the record was evicted"))
    frames.append(flow.segment(filler(rng, 12), note="goes on"))
    return frames


def flow_reset_cases():
    rng = random.Random(61)
    flow = TcpFlow("10.30.0.1", "10.30.1.1", 54001, 80, seq=5151, port=2)
    before = split_then_fill_cases(flow, b"SPLI", 5000, rng)
    after = [flow.segment(b"TSIG" + filler(rng, 10), note="resumes after the reset"),
             flow.segment(filler(rng, 12) + b"EVIL", note="goes on"),
             flow.segment(b"CODE" + filler(rng, 12), note="split drop after the reset")]
    return before, after


def flow_epoch_cases():
    rng = random.Random(67)
    frames = []
    other = TcpFlow("10.31.0.2", "10.31.1.1", 55002, 80, seq=10, port=0)
    frames.append(other.segment(filler(rng, 30), note="other flow"))
    flow = TcpFlow("10.31.0.1", "10.31.1.1", 55001, 80, seq=20, port=1)
    jumbo = filler(rng, MAX_FRAME - 14 - 20 - 20 - 4) + b"SPLI"
    frames.append(flow.segment(jumbo, note="jumbo, scanned under the first image"))
    frames.append(flow.segment(b"TSIG" + filler(rng, 10), note="next packet, new image"))
    frames.append(flow.segment(filler(rng, 10) + b"EVIL", note="carry under the new image"))
    frames.append(flow.segment(b"CODE" + filler(rng, 10), note="completes the split drop"))
    frames.append(other.segment(filler(rng, 30), note="other flow"))
    return frames


def unscanned_jumbos(count, note):
    """Non-IP jumbos, forwarded unscanned, that only take wire time."""
    packet = Ether(src=MAC_A, dst=MAC_B, type=0x88B5) / Raw(bytes(MAX_FRAME - 14))
    return [Frame(packet, note=note, expect="not_ip") for _ in range(count)]


def flow_split_slices_cases():
    # With two slices, J1 holds one slice, so the first half goes to the other. J2
    # arrives once that slice is idle again and takes it, and the second half comes
    # after J1 has ended and before J2 has, when only J1's slice is free.
    rng = random.Random(71)
    frames = []
    for cut in range(1, 8):
        busy_first = TcpFlow(f"10.40.{cut}.1", "10.40.0.1", 56000 + cut, 80, seq=rng.getrandbits(32))
        busy_second = TcpFlow(f"10.40.{cut}.2", "10.40.0.1", 56100 + cut, 80, seq=rng.getrandbits(32))
        flow = TcpFlow(f"10.40.{cut}.3", "10.40.0.1", 56200 + cut, 80, seq=rng.getrandbits(32),
                       port=cut % 4)
        room = tcp_payload_room(MAX_FRAME)
        frames.append(busy_first.segment(filler(rng, room), note=f"cut {cut} J1"))
        frames.append(flow.segment(filler(rng, 20) + b"SPLITSIG"[:cut], note=f"cut {cut} first half"))
        frames.extend(unscanned_jumbos(4, "wire time"))
        frames.append(busy_second.segment(filler(rng, room), note=f"cut {cut} J2"))
        frames.extend(unscanned_jumbos(5, "wire time"))
        frames.append(flow.segment(b"SPLITSIG"[cut:] + filler(rng, 17), note=f"cut {cut} second half"))
        frames.extend(unscanned_jumbos(4, "both slices drain"))
    return frames


# Chain handover cases

CHAIN_SIGNATURES = [
    (1, b"EVILCODE", "stat=1", "split across segments"),
    (2, b"ABCDEFGH", "stat=2", "continues a prefix of signature 3"),
    (3, b"ZZZZABCDQQQQ", "stat=3", "holds the first half of signature 2"),
]


def non_ip_minimum(note):
    """An unscanned 60-byte frame that only takes wire time."""
    packet = Ether(src=MAC_A, dst=MAC_B, type=0x88B5) / Raw(bytes(MIN_FRAME - 14))
    return Frame(packet, note=note, expect="not_ip")


def flow_chain_return_cases(blocks=48, resends=24):
    # A jumbo of flow J holds one slice, so the short segments of flows F and G behind it
    # all go to the other slice E in arrival order: F ends its first half of EVILCODE, G
    # follows with two segments and F goes on, all within a few cycles of each other. G
    # keeps the same sequence numbers as F, and its segment at F's next number starts with
    # CODE, so a carry or lane state taken from the wrong flow either loses EVILCODE in F
    # or finds it in G. Unscanned jumbos then let both slices drain.
    rng = random.Random(211)
    start = rng.getrandbits(32)
    f = TcpFlow("10.61.0.1", "10.61.0.9", 41000, 80, seq=start, port=1)
    g = TcpFlow("10.61.0.2", "10.61.0.9", 41001, 80, seq=start, port=2)
    holder = TcpFlow("10.61.0.3", "10.61.0.9", 41002, 80, seq=rng.getrandbits(32), port=3)
    room = tcp_payload_room(MAX_FRAME)
    frames = [f.segment(filler(rng, 6), note="F opens"), g.segment(filler(rng, 6), note="G opens")]
    for block in range(blocks):
        first = rng.randint(2, 40)
        g_third = rng.randint(0, 12)
        g_fourth = rng.randint(2, 12)
        jumbo = holder.segment(filler(rng, room), note=f"block {block} J holds a slice")
        g_open = g.segment(filler(rng, first + 4), note=f"block {block} G to F's number")
        # G's segment before the block goes ahead of the jumbo on half the blocks
        frames += [g_open, jumbo] if block % 2 else [jumbo, g_open]
        frames.append(f.segment(filler(rng, first) + b"EVIL", note=f"block {block} F first half"))
        frames.append(g.segment(b"CODE" + filler(rng, g_third), note=f"block {block} G at F's number"))
        frames.append(g.segment(filler(rng, g_fourth), note=f"block {block} G goes on"))
        if block % 4 == 3:
            frames += [non_ip_minimum(f"block {block} wire time") for _ in range(rng.randint(1, 4))]
        frames.append(f.segment(b"CODE" + filler(rng, g_third + g_fourth),
                                note=f"block {block} F second half"))
        frames.extend(unscanned_jumbos(8, "both slices drain"))

    # F, an old retransmission of F, then F again, on the slice that J leaves free
    for block in range(resends):
        first = rng.randint(8, 40)
        begin = f.seq
        frames.append(holder.segment(filler(rng, room), note=f"resend block {block} J holds a slice"))
        f_first = f.segment(filler(rng, first) + b"EVIL", note=f"resend block {block} F first half")
        kind = block % 3
        if kind == 0:
            old = f.segment(b"CODE" + filler(rng, 2), seq=(begin - 8) & 0xFFFFFFFF, advance=False,
                            note=f"resend block {block} wholly old, other bytes")
        elif kind == 1:
            old = Frame(f_first.data, port=f.port, note=f"resend block {block} first half again",
                        expect="tcp")
        else:
            old = f.segment(b"CODE" + filler(rng, 4), seq=(f.seq - 8) & 0xFFFFFFFF, advance=False,
                            note=f"resend block {block} ends at the expected number, other bytes")
        f_second = f.segment(b"CODE" + filler(rng, rng.randint(2, 12)),
                             note=f"resend block {block} F second half")
        frames += [f_first, old, f_second]
        frames.extend(unscanned_jumbos(8, "both slices drain"))
    return frames


def flow_chain_split_cases(repeats=4):
    # ABCDEFGH split after ABCD at the end of a segment that ends ZZZZABCD, with the
    # stream length of that segment at every remainder modulo 4, the second half right
    # behind it or behind a segment of flow H. H keeps the flow's sequence numbers and
    # starts EFGH there, so a lane state handed to the wrong flow shows up in H. On even
    # repeats a jumbo of another flow holds one slice first, so every short segment goes
    # to the other slice.
    rng = random.Random(223)
    holder = TcpFlow("10.62.0.3", "10.62.0.9", 42999, 80, seq=rng.getrandbits(32), port=3)
    room = tcp_payload_room(MAX_FRAME)
    frames = []
    flow_number = 0
    for alignment in range(4):
        for between in (False, True):
            for repeat in range(repeats):
                flow_number += 1
                start = rng.getrandbits(32)
                port = flow_number % 4
                flow = TcpFlow(f"10.62.{flow_number}.1", "10.62.0.9", 42000 + flow_number, 80,
                               seq=start, port=port)
                other = TcpFlow(f"10.62.{flow_number}.2", "10.62.0.9", 42500 + flow_number, 80,
                                seq=start, port=port)
                opening = rng.randint(4, 20)
                carried = 3 if opening >= 3 else opening
                body = rng.randint(0, 12)
                body += (alignment - (carried + body + 8)) % 4
                where = f"alignment {alignment}, {'behind H' if between else 'back to back'}"
                held = repeat % 2 == 0
                if held:
                    frames.append(holder.segment(filler(rng, room), note=f"{where} J holds a slice"))
                frames.append(flow.segment(filler(rng, opening), note=f"{where} opens"))
                frames.append(flow.segment(filler(rng, body) + b"ZZZZABCD", note=f"{where} first half"))
                if between:
                    frames.append(other.segment(filler(rng, opening + body + 8),
                                                note=f"{where} H to the flow's number"))
                    frames.append(other.segment(b"EFGH" + filler(rng, rng.randint(2, 10)),
                                                note=f"{where} H at the flow's number"))
                second = b"QQQQ" if repeat == repeats - 1 and not between else b"EFGH"
                frames.append(flow.segment(second + filler(rng, rng.randint(2, 20)),
                                           note=f"{where} second half {second.decode()}"))
                if held:
                    frames.extend(unscanned_jumbos(8, "both slices drain"))
    return frames

def truncated_inside(flow, options, cut_into, note, ip_options=None, whole_ip_length=False):
    """A frame of the flow cut cut_into bytes past the start of its TCP options."""
    if flow.v6:
        network = ipv6(flow.src, flow.dst) / hop_by_hop(16)
    else:
        network = ipv4(flow.src, flow.dst, options=ip_options or [])
    packet = ether() / network / TCP(sport=flow.sport, dport=flow.dport, seq=flow.seq, flags="PA",
                                     options=options) / b"never scanned"
    tcp_start = len(bytes(packet)) - len(bytes(packet[TCP]))
    length = tcp_start + 20 + cut_into
    return cut_frame(packet, length, note, whole_ip_length)


def cut_frame(packet, length, note, whole_ip_length=False):
    packet = packet.copy()
    if not whole_ip_length:
        if IP in packet:
            packet[IP].len = length - 14
            del packet[IP].chksum
        else:
            packet[IPv6].plen = length - 14 - 40
    data = bytes(packet)[:length]
    expect = "bad_length" if whole_ip_length else "truncated"
    return Frame(pad(data), port=0, note=note, expect=expect)


def flow_truncated_options_cases():
    rng = random.Random(73)
    frames = []
    flow = TcpFlow("10.41.0.1", "10.41.1.1", 57001, 80, seq=0xFFFFFFE0, port=1)
    timestamps = [("MSS", 1460), ("SAckOK", b""), ("Timestamp", (7, 9))]
    frames.append(flow.segment(filler(rng, 20) + b"SPLI", note="first half"))
    frames.append(truncated_inside(flow, timestamps, 9, "cut 3 bytes into the timestamp option"))
    frames.append(flow.segment(b"TSIG" + filler(rng, 12) + b"EVI", note="completes, starts the drop"))
    padded_mss = [("NOP", None)] * 4 + [("MSS", 1460), ("WScale", 7), ("NOP", None)]
    frames.append(truncated_inside(flow, padded_mss, 5, "cut after the MSS kind byte"))
    frames.append(truncated_inside(flow, [("WScale", 7), ("MSS", 1460)], 5,
                                   "cut inside MSS, ip length whole", whole_ip_length=True))
    frames.append(flow.segment(b"LCODE" + filler(rng, 10), note="completes the drop"))
    frames.append(flow.segment(filler(rng, 14) + b"SP", note="first half again"))

    # Cut inside an IPv4 option of the same flow, so no TCP header is left
    option = IPOption(b"\x07" + bytes([39, 4]) + bytes(37))
    packet = ether() / ipv4(flow.src, flow.dst, options=[option]) / TCP(
        sport=flow.sport, dport=flow.dport, seq=flow.seq) / b"never scanned"
    frames.append(Frame(pad(bytes(packet)[:14 + 20 + 17]), note="cut inside the ipv4 option",
                        expect="truncated"))
    frames.append(flow.segment(b"LITSIG" + filler(rng, 9), note="completes across the cut frame"))

    # IPv6 flow, cut inside the SACK option
    v6 = TcpFlow("2001:db8:41::1", "2001:db8:41::2", 57002, 8080, seq=77, v6=True, port=2)
    sack = [("NOP", None), ("NOP", None), ("SAck", (100, 200, 300, 400))]
    frames.append(v6.segment(filler(rng, 25) + b"SPLITS", note="ipv6 first half"))
    frames.append(truncated_inside(v6, sack, 7, "ipv6 cut inside the SACK block"))
    frames.append(v6.segment(b"IG" + filler(rng, 10), note="ipv6 completes"))
    return frames


def flow_joined_miss_cases():
    rng = random.Random(79)
    flow = TcpFlow("10.42.0.1", "10.42.1.1", 58001, 80, seq=31337, port=3)
    frames = split_then_fill_cases(flow, b"SPLI", 5000, rng)
    frames.append(flow.segment(b"TSIG" + filler(rng, 3) + b"EV", note="miss on the evicted record"))
    frames.append(flow.segment(b"ILCOD", note="joins the open miss"))
    frames.append(flow.segment(b"E" + filler(rng, 6), note="joins it too, completes the drop"))
    return frames


def flow_timeout_cases():
    # The testbench moves the time input on past FLOW_TIMEOUT once the first part
    # has left, so every flow comes back to a record that has timed out
    rng = random.Random(97)
    frames = []
    carried = TcpFlow("10.45.0.1", "10.45.1.1", 61001, 80, seq=4000, port=0)
    killed = TcpFlow("10.45.0.2", "10.45.1.1", 61002, 80, seq=5000, port=1)
    frames.append(carried.segment(filler(rng, 20) + b"SPLI", note="first half before the idle time"))
    frames.append(killed.segment(filler(rng, 4) + b"KILLFLOW" + filler(rng, 4), note="drop-flow verdict"))
    frames.append(killed.segment(filler(rng, 12), note="dropped by the flag"))
    frames.append(Frame(pad(ether() / ipv4("10.45.0.3", "10.45.1.1") / UDP(sport=61003, dport=53) /
                            (filler(rng, 10) + b"SPLI")), port=2, note="udp before", expect="udp"))
    frames.append(carried.segment(b"TSIG" + filler(rng, 10) + b"EVIL", note="after the idle time, no carry"))
    frames.append(killed.segment(filler(rng, 12), note="drop-flow cleared by the restart"))
    frames.append(Frame(pad(ether() / ipv4("10.45.0.3", "10.45.1.1") / UDP(sport=61003, dport=53) /
                            (b"TSIG" + filler(rng, 10))), port=2, note="udp after", expect="udp"))
    frames.append(carried.segment(b"CODE" + filler(rng, 10), note="carry again after the restart"))
    return frames


def flow_unscanned_cases():
    # Frame 3 arrives with OVERLOAD_THRESHOLD at 0, so it is forwarded unscanned
    rng = random.Random(101)
    frames = []
    flow = TcpFlow("10.46.0.1", "10.46.1.1", 62001, 80, seq=0xFFFFFFF0, port=3)
    frames.append(flow.segment(filler(rng, 24) + b"SPLI", note="first half"))
    second_seq = flow.seq
    bad = flow.segment(b"TSIG" + filler(rng, 12), seq=(second_seq + (1 << 30)) & WORD_MASK,
                       advance=False, note="mac error with a corrupted sequence number")
    bad.mac_error = True
    bad.expect = "mac_error"
    frames.append(bad)
    frames.append(Frame(pad(ether() / ipv4(flow.src, flow.dst, flags="MF", frag=0, id=9) /
                            TCP(sport=flow.sport, dport=flow.dport, seq=second_seq) / b"fragment"),
                        port=3, note="first fragment of the same 5-tuple", expect="fragment"))
    frames.append(flow.segment(b"TSIG" + filler(rng, 12), advance=False,
                               note="copy forwarded unscanned by the overload policy"))
    frames.append(flow.segment(b"TSIG" + filler(rng, 8) + b"EVIL", note="scanned, completes the split"))
    frames.append(flow.segment(b"CODE" + filler(rng, 10), note="completes the drop"))
    return frames


def flow_pool_recycle_cases(wave=5000, carried=24):
    # Two waves of new flows with an idle period between them that the testbench
    # stretches past FLOW_TIMEOUT and long enough for the table sweep. Together they
    # hold more flows than the 8,192 records of the make pnr pool.
    rng = random.Random(103)
    returning = [TcpFlow(f"10.47.0.{index + 1}", "10.47.1.1", 63000 + index, 80,
                         seq=rng.getrandbits(32), port=index % 4) for index in range(carried)]
    fresh = [TcpFlow(f"10.48.0.{index + 1}", "10.48.1.1", 63500 + index, 80,
                     seq=rng.getrandbits(32), port=index % 4) for index in range(carried)]

    # First wave, with the first half of a split signature in some flows
    frames = []
    first_wave = new_syn_flows(wave, 112)
    step = wave // carried
    for index, flow in enumerate(returning):
        frames.extend(first_wave[index * step:(index + 1) * step])
        frames.append(flow.segment(filler(rng, 12) + b"SPLI", note="first half before the sweep"))
    frames.extend(first_wave[carried * step:])

    # Second wave: the returning flows are new, and new flows carry across segments
    second_wave = new_syn_flows(wave, 120)
    for index, flow in enumerate(returning):
        frames.append(flow.segment(b"TSIG" + filler(rng, 12), note="back after the sweep, no carry"))
        frames.append(fresh[index].segment(filler(rng, 12) + b"EVIL", note="new flow, first half"))
        frames.extend(second_wave[index * step:(index + 1) * step])
        frames.append(fresh[index].segment(b"CODE" + filler(rng, 12), note="completes the drop"))
        frames.append(flow.segment(filler(rng, 12) + b"SPLI", note="returned flow, first half"))
        frames.append(flow.segment(b"TSIG" + filler(rng, 12), note="carry on the new record"))
    frames.extend(second_wave[carried * step:])
    return frames


def flow_timeout_return_cases():
    # The testbench moves the time input on past FLOW_TIMEOUT after frame 4 and waits
    # for the table sweep, so every flow comes back to a freed record as a new flow
    rng = random.Random(107)
    frames = []
    carried = TcpFlow("10.49.0.1", "10.49.1.1", 64001, 80, seq=7000, port=0)
    restarted = TcpFlow("10.49.0.2", "10.49.1.1", 64002, 80, seq=9000, port=1)
    killed = TcpFlow("10.49.0.3", "10.49.1.1", 64003, 80, seq=11000, port=2)
    frames.append(carried.segment(filler(rng, 20) + b"SPLI", note="first half before the idle time"))
    old_seq = restarted.seq
    frames.append(restarted.segment(filler(rng, 40), note="moves the expected sequence on"))
    frames.append(killed.segment(filler(rng, 4) + b"KILLFLOW" + filler(rng, 4), note="drop-flow verdict"))
    frames.append(Frame(pad(ether() / ipv4("10.49.0.4", "10.49.1.1") / UDP(sport=64004, dport=53) /
                            filler(rng, 20)), port=3, note="udp before", expect="udp"))
    frames.append(killed.segment(filler(rng, 12), note="dropped by the flag"))
    frames.append(carried.segment(b"TSIG" + filler(rng, 10) + b"EVIL", note="back as a new flow, no carry"))
    frames.append(restarted.segment(filler(rng, 12) + b"SPLI", seq=old_seq,
                                    note="old sequence number, a first packet of the new flow"))
    frames.append(restarted.segment(b"TSIG" + filler(rng, 12), note="in order behind it, carry"))
    frames.append(killed.segment(filler(rng, 12), note="drop-flow gone with the record"))
    frames.append(Frame(pad(ether() / ipv4("10.49.0.4", "10.49.1.1") / UDP(sport=64004, dport=53) /
                            filler(rng, 20)), port=3, note="udp after", expect="udp"))
    frames.append(carried.segment(b"CODE" + filler(rng, 10), note="carry on the new record"))
    return frames


# Pieces of signatures of the flow set that the random cases cut across segments
RANDOM_SPLITS = (b"SPLITSIG", b"EVILCODE", b"KILLFLOW", b"RETRANSMIT", b"XYXYXYXYXY", b"abcab",
                 b"%&@", b"Zq#")
RANDOM_BYTES = FILLER + b"abcdXYZq#%&@!~SPLITEVOD\x00\x01"


# Header shapes of one TCP segment: VLAN tags by TPID, IPv4 option bytes, IPv6
# extension headers by kind and length, and TCP options. The flow key ignores all of them.
VLAN_STACKS = ((), (0x8100,), (0x88A8, 0x8100), (0x8100, 0x8100), (0x88A8,))
EXTENSION_CHAINS = (
    (),
    (("hop", 8),),
    (("hop", 8), ("routing", 8)),
    (("hop", 16), ("routing", 8), ("dest", 8)),
    (("hop", 8), ("routing", 8), ("dest", 24), ("atomic", 8)),
    (("dest", 8), ("atomic", 8)),
)
TCP_OPTION_SETS = (
    (),
    (("MSS", 1460),),
    (("NOP", None), ("NOP", None), ("Timestamp", (7, 9))),
    (("MSS", 1460), ("SAckOK", b""), ("Timestamp", (1, 2)), ("NOP", None), ("WScale", 7)),
    (("NOP", None), ("NOP", None), ("SAck", (100, 200, 300, 400, 500, 600))),
)


def random_shape(rng, v6):
    shape = {"vlans": rng.choice(VLAN_STACKS), "tcp_options": rng.choice(TCP_OPTION_SETS)}
    if v6:
        shape["extensions"] = rng.choice(EXTENSION_CHAINS)
    else:
        shape["ip_option_words"] = rng.choice((0, 0, 1, 3, 10))
    return shape


def tcp_option_bytes(options):
    return len(bytes(TCP(options=list(options)))) - 20


def shape_bytes(shape):
    return (4 * len(shape.get("vlans", ())) + 4 * shape.get("ip_option_words", 0)
            + sum(length for _, length in shape.get("extensions", ()))
            + tcp_option_bytes(shape.get("tcp_options", ())))


def extension_header(kind, length):
    if kind == "hop":
        return hop_by_hop(length)
    if kind == "dest":
        return dest_opts(length)
    if kind == "routing":
        return IPv6ExtHdrRouting()
    return atomic_fragment()


def link_layers(vlans, inner):
    """Ethernet and the VLAN tags, the last tag naming the inner EtherType."""
    types = list(vlans) + [inner]
    packet = ether(types[0])
    for index, tpid in enumerate(vlans):
        tag = Dot1AD if tpid == 0x88A8 else Dot1Q
        packet = packet / tag(vlan=100 + index, type=types[index + 1])
    return packet


def network_layers(flow, ip_option_words=0, extensions=(), **ip_fields):
    if flow.v6:
        network = ipv6(flow.src, flow.dst)
        for kind, length in extensions:
            network = network / extension_header(kind, length)
        return network
    options = []
    if ip_option_words:
        options = [IPOption(b"\x07" + bytes([ip_option_words * 4 - 1, 4])
                            + bytes(ip_option_words * 4 - 3))]
    return ipv4(flow.src, flow.dst, options=options, **ip_fields)


def shaped_segment(flow, payload, seq=None, advance=True, note="", vlans=(), ip_option_words=0,
                   extensions=(), tcp_options=()):
    seq = flow.seq if seq is None else seq
    packet = (link_layers(vlans, 0x86DD if flow.v6 else 0x0800)
              / network_layers(flow, ip_option_words, extensions)
              / TCP(sport=flow.sport, dport=flow.dport, seq=seq, ack=1, flags="PA", window=8192,
                    options=list(tcp_options))
              / Raw(payload))
    if advance:
        flow.seq = (seq + len(payload)) & WORD_MASK
    return Frame(pad(packet), port=flow.port, note=note, expect="tcp")


def ends_at(segment, seq):
    """True for a sent segment of two bytes or more that ends where the flow goes on."""
    return segment is not None and len(segment[1]) > 1 and (segment[0] + len(segment[1])) & WORD_MASK == seq


def fragment_of(flow, payload, rng, note=""):
    """A fragment of the flow's own 5-tuple, first (with the TCP header) or later."""
    first = rng.random() < 0.5
    tcp = TCP(sport=flow.sport, dport=flow.dport, seq=flow.seq, flags="PA") / Raw(payload)
    if flow.v6:
        if first:
            packet = ether() / ipv6(flow.src, flow.dst) / IPv6ExtHdrFragment(offset=0, m=1, id=5) / tcp
        else:
            packet = (ether() / ipv6(flow.src, flow.dst)
                      / IPv6ExtHdrFragment(offset=rng.randrange(1, 200), m=rng.randrange(2), id=5, nh=6)
                      / Raw(payload))
    elif first:
        packet = ether() / ipv4(flow.src, flow.dst, flags="MF", id=5) / tcp
    else:
        packet = (ether() / ipv4(flow.src, flow.dst, flags=rng.choice(("MF", 0)),
                                 frag=rng.randrange(1, 200), id=5, proto=6) / Raw(payload))
    return Frame(pad(packet), port=flow.port, note=note, expect="fragment")


def flow_random_cases(seed, flow_count=300, packet_count=1500, bursts=(400, 1000), burst=1200,
                      shapes=False, fragments=False, overlaps=False):
    """IMIX over TCP and UDP flows with split signatures, resends, gaps, MAC errors and
    truncated frames.

    Bursts of new flows fill the context cache, so that idle flows are evicted and
    later come back through DRAM reads. With shapes, every TCP segment takes a random
    set of VLAN tags, IPv4 options, IPv6 extension headers and TCP options. With
    fragments, fragments of the flows' own 5-tuples come between their segments, and
    with overlaps, resends may start inside the last segment and run past it.
    """
    rng = random.Random(seed)
    flows = []
    for index in range(flow_count):
        kind = rng.random()
        port = index % 4
        if kind < 0.7:
            flows.append(TcpFlow(f"10.{160 + (index >> 8)}.{index & 0xFF}.1", "10.210.0.1",
                                 20000 + index, rng.choice((80, 443, 8080)),
                                 seq=rng.getrandbits(32), port=port))
        elif kind < 0.8:
            flows.append(TcpFlow(f"2001:db8:7::{index + 1:x}", "2001:db8:8::1", 20000 + index,
                                 rng.choice((80, 443)), seq=rng.getrandbits(32), v6=True,
                                 port=port))
        else:
            flows.append((f"10.{170 + (index >> 8)}.{index & 0xFF}.1", 20000 + index, port))
    pending = {}
    sent = {}
    sizes = [64] * 7 + [594] * 4 + [1518]
    frames = []
    mixed = 0
    while mixed < packet_count:
        if mixed in bursts:
            frames.extend(new_syn_flows(burst, 176 + 16 * bursts.index(mixed)))
        mixed += 1
        index = rng.randrange(flow_count)
        flow = flows[index]
        size = rng.choice(sizes)
        if isinstance(flow, tuple):
            src, sport, port = flow
            room = max(1, size - 4 - 14 - 20 - 8)
            data = random_bytes(rng, room, RANDOM_BYTES)
            frames.append(Frame(pad(ether() / ipv4(src, "10.211.0.1") /
                                    UDP(sport=sport, dport=4000) / data),
                                port=port, note=f"udp flow {index}", expect="udp"))
            continue

        room = max(4, tcp_payload_room(size - 4, flow.v6))
        shape = random_shape(rng, flow.v6) if shapes else {}
        if shapes:
            room = max(4, room - shape_bytes(shape))
        event = rng.random()
        added = rng.random() if fragments or overlaps else 1.0
        if fragments and added < 0.03:
            frames.append(fragment_of(flow, random_bytes(rng, room, RANDOM_BYTES), rng,
                                      note=f"flow {index} fragment"))
            continue
        if overlaps and added < 0.07 and ends_at(sent.get(index), flow.seq):
            seq, payload = sent[index]
            skip = rng.randrange(1, len(payload))
            extra = random_bytes(rng, rng.randrange(1, 40), RANDOM_BYTES)
            frames.append(shaped_segment(flow, payload[skip:] + extra, seq=(seq + skip) & WORD_MASK,
                                         note=f"flow {index} overlap", **shape))
            sent[index] = ((seq + skip) & WORD_MASK, payload[skip:] + extra)
            pending.pop(index, None)
            continue
        if event < 0.04 and index in sent:
            seq, payload = sent[index]
            if rng.random() < 0.5:
                payload = random_bytes(rng, len(payload), RANDOM_BYTES)
            frames.append(flow.segment(payload, seq=seq, advance=False,
                                       note=f"flow {index} resend"))
            continue
        if event < 0.07:
            bad = flow.segment(random_bytes(rng, room, RANDOM_BYTES),
                               seq=(flow.seq + (1 << 30)) & WORD_MASK, advance=False,
                               note=f"flow {index} mac error")
            bad.mac_error = True
            bad.expect = "mac_error"
            frames.append(bad)
            continue
        if event < 0.09:
            frames.append(flow.truncated(note=f"flow {index} truncated"))
            continue
        if event < 0.11:
            flow.seq = (flow.seq + rng.randrange(1, 3000)) & WORD_MASK

        head = pending.pop(index, b"")
        tail = b""
        if rng.random() < 0.2:
            piece = rng.choice(RANDOM_SPLITS)
            cut = rng.randrange(1, len(piece))
            tail = piece[:cut]
            pending[index] = piece[cut:]
        body = random_bytes(rng, max(0, room - len(head) - len(tail)), RANDOM_BYTES)
        seq = flow.seq
        payload = head + body + tail
        if shapes:
            frames.append(shaped_segment(flow, payload, note=f"flow {index}", **shape))
        else:
            frames.append(flow.segment(payload, note=f"flow {index}"))
        sent[index] = (seq, payload)
    return frames


# Flow index rows of the make pnr build, from the hash of the flow-tracking
# specification, under the seeds that the testbench writes for +flow_seeds
INDEX_SEEDS = (0x12345678, 0x9ABCDEF0, 0x0F1E2D3C)
INDEX_ROW_BITS = 10
WORD_MASK = 0xFFFFFFFF


def tribica_hash(key, seed):
    value = (key ^ seed) & WORD_MASK
    value = (value + (value << 10)) & WORD_MASK
    value ^= value >> 6
    value = (value + (value << 3)) & WORD_MASK
    value ^= value >> 11
    value = (value + (value << 15)) & WORD_MASK
    value ^= value >> 13
    return value


def row_seed(base, position):
    return base ^ ((0x9E3779B9 * (position + 1)) & WORD_MASK)


def index_words(src, dst, sport, dport, protocol=6):
    words = [0] * 10
    words[0] = int.from_bytes(bytes(map(int, src.split("."))), "big")
    words[4] = int.from_bytes(bytes(map(int, dst.split("."))), "big")
    words[8] = sport << 16 | dport
    words[9] = protocol << 1
    return words


def index_rows(src, dst, sport, dport, protocol=6):
    """Left and right rows of an IPv4 flow."""
    words = index_words(src, dst, sport, dport, protocol)
    rows = []
    for base in INDEX_SEEDS[:2]:
        folded = 0
        for position, word in enumerate(words):
            folded ^= tribica_hash(word, row_seed(base, position))
        rows.append(folded >> (32 - INDEX_ROW_BITS))
    return tuple(rows)


def targeted_source(index, rows, side, dst, dport):
    """A burst flow whose row on one side is one of the given rows."""
    src = f"10.{80 + (index >> 12)}.{(index >> 8) & 0xF}.{index & 0xFF}"
    base = INDEX_SEEDS[side]
    words = index_words(src, dst, 0, dport)
    fixed = 0
    for position, word in enumerate(words):
        if position != 8:
            fixed ^= tribica_hash(word, row_seed(base, position))
    port_seed = row_seed(base, 8)
    for sport in range(1024, 65536):
        folded = fixed ^ tribica_hash(sport << 16 | dport, port_seed)
        if folded >> (32 - INDEX_ROW_BITS) in rows:
            assert index_rows(src, dst, sport, dport)[side] in rows
            return src, sport
    raise ValueError(f"no source port puts flow {index} on rows {rows}")


def flow_row_crowd_cases(count=48, rounds=8, fill=1100, row=321):
    # 48 flows whose left index row is the same under the seeds the testbench writes,
    # so six times a row's eight entries share it and their lookups meet on that row.
    # Signatures are cut across their segments, and 1,100 new flows after round 3 evict
    # them, so later rounds read their records back with the DRAM reordering.
    rng = random.Random(193)
    flows = []
    for index in range(count):
        src, sport = targeted_source(index, {row}, 0, "10.192.0.1", 80)
        assert index_rows(src, "10.192.0.1", sport, 80)[0] == row
        flows.append(TcpFlow(src, "10.192.0.1", sport, 80, seq=rng.getrandbits(32),
                             port=index % 4))
    pieces = (b"SPLITSIG", b"EVILCODE", b"Zq#", b"abcab", b"\x00\x00\x00\x01")
    pending = {}
    frames = []
    for round_number in range(rounds):
        if round_number == 3:
            frames += [minimum_segment(flow, note="evicts") for flow in flow_group(fill, 60, rng)]
        for index in rng.sample(range(count), count):
            flow = flows[index]
            head = pending.pop(index, b"")
            tail = b""
            if rng.random() < 0.5:
                piece = rng.choice(pieces)
                cut = rng.randrange(1, len(piece))
                tail, pending[index] = piece[:cut], piece[cut:]
            body = filler(rng, rng.choice((0, 2, 6, 20, 100, 500)))
            frames.append(flow.segment(head + body + tail, note=f"flow {index} round {round_number}"))
    return frames


def flow_new_4096_full_cases(fill=8090, burst=4096, jumbos=8):
    # The make pnr pool holds 8,192 records, so after the fill and the two held flows
    # the burst takes the last 100 and then displaces 3,996 idle flows. The held flows
    # keep packets in flight through the burst, and every other burst flow shares a row
    # with one of them, so each displacement there has to pass it over.
    rng = random.Random(89)

    # The fill comes in groups of 500 with unscanned jumbos between them, so that the
    # slices keep up with it and the buffer stays clear of the overload threshold
    frames = []
    fill_flows = new_syn_flows(fill, 96)
    for start in range(0, fill, 500):
        frames.extend(fill_flows[start:start + 500])
        frames.extend(unscanned_jumbos(4, "lets the slices catch up"))
    held = [TcpFlow(f"10.44.0.{index + 1}", "10.44.1.1", 60000 + index, 80,
                    seq=rng.getrandbits(32), port=index) for index in range(2)]
    room = tcp_payload_room(MAX_FRAME)
    for step in range(jumbos):
        for index, flow in enumerate(held):
            head = b"TSIG" if step > 0 else b""
            tail = b"SPLI" if step + 1 < jumbos else b"EVIL"
            body = filler(rng, room - len(head) - len(tail))
            frames.append(flow.segment(head + body + tail, note=f"held flow {index} jumbo {step}"))

    dst, dport = "192.0.2.7", 443
    rows = [index_rows(flow.src, flow.dst, flow.sport, flow.dport) for flow in held]
    for index in range(burst):
        if index % 2:
            side = index // 2 % 2
            src, sport = targeted_source(index, {pair[side] for pair in rows}, side, dst, dport)
        else:
            src, sport = f"10.{80 + (index >> 12)}.{(index >> 8) & 0xF}.{index & 0xFF}", 1024
        packet = ether() / ipv4(src, dst) / TCP(sport=sport, dport=dport, seq=index * 104729,
                                                 flags="S") / bytes(6)
        assert len(packet) == MIN_FRAME
        frames.append(Frame(packet, port=index % 4, expect="tcp", note="burst flow"))

    for index, flow in enumerate(held):
        frames.append(flow.segment(b"CODE" + filler(rng, 12), note=f"held flow {index} completes the drop"))
        frames.append(flow.segment(filler(rng, 12), note=f"held flow {index} goes on"))
    return frames


# Cases of the revised flow tracker, engine slice and alert path

def flow_group(count, base, rng, dport=80):
    """TCP flows with sources 172.base.x.y, spread over the four ports."""
    return [TcpFlow(f"172.{base + (index >> 16)}.{(index >> 8) & 0xFF}.{index & 0xFF}",
                    "198.51.100.1", 20000 + (index & 0x7FFF), dport, seq=rng.getrandbits(32),
                    port=index % 4) for index in range(count)]


def minimum_segment(flow, head=b"", note=""):
    """A 64-byte frame on the wire, its 6-byte payload starting with head."""
    payload = head + FILLER[:MIN_TCP_PAYLOAD - len(head)]
    frame = flow.segment(payload, note=note)
    assert len(frame.data) == MIN_FRAME
    return frame


def flow_reset_pending_cases(count=1200, fresh=1200):
    # Before the reset every flow ends in the first half of SPLITSIG, then comes back
    # through a miss while the testbench holds the DRAM responses, so misses are open
    # and dirty ways are cached when the reset comes. After it, new flows take the same
    # records from the pool's counter, and the old flows send the second half.
    rng = random.Random(131)
    old = flow_group(count, 16, rng)
    before = [flow.segment(filler(rng, 12) + b"SPLI", note="first half") for flow in old]
    before += [flow.segment(filler(rng, 12), note="misses on its record") for flow in old]
    new = flow_group(fresh, 17, rng)
    after = [flow.segment(b"TSIG" + filler(rng, 12), note="new flow on a used record")
             for flow in new]
    after += [flow.segment(b"TSIG" + filler(rng, 12), note="old flow, new after the reset")
              for flow in old]
    after += [flow.segment(filler(rng, 12) + b"EVIL", note="new flow goes on") for flow in new]
    after += [flow.segment(b"CODE" + filler(rng, 12), note="split drop on a used record")
              for flow in new[:64]]
    return before, after


def flow_dram_slow_cases(count=2048, rounds=3, new_every=3):
    # Returning flows miss the 1,024-entry cache of the make pnr build on every round, so
    # every packet but the new flows needs a record read. Signatures stay inside one
    # packet, so a packet's verdict does not depend on which earlier packets were scanned.
    rng = random.Random(137)
    flows = flow_group(count, 20, rng)
    fresh = iter(flow_group(count, 22, rng))

    def head(index, round_number):
        slot = (index + round_number) % 16
        return b"%&@" if slot == 0 else b"Zq#" if slot == 8 else b""

    frames = [minimum_segment(flow, head(index, 0), "new flow") for index, flow in
              enumerate(flows)]
    for round_number in range(1, rounds + 1):
        for index, flow in enumerate(flows):
            frames.append(minimum_segment(flow, head(index, round_number), "misses"))
            if index % new_every == new_every - 1:
                frames.append(minimum_segment(next(fresh), head(index, 5), "new flow"))
    return frames


def flow_new_drop_cases(fill=1024, count=4096):
    # New flows at line rate after the cache is full, so each one evicts a dirty record,
    # three in four with a drop verdict that records a dropped range
    rng = random.Random(139)
    frames = []
    for index, flow in enumerate(flow_group(fill + count, 24, rng)):
        frames.append(minimum_segment(flow, b"" if index % 4 == 3 else b"%&@",
                                      "fills the cache" if index < fill else "evicts"))
    return frames


def flow_alert_rate_cases(count=256, rounds=16):
    # Every packet alerts (Zq#), 64-byte frames back to back over flows that stay cached
    rng = random.Random(149)
    flows = flow_group(count, 26, rng)
    return [minimum_segment(flow, b"Zq#", "alerts") for _ in range(rounds) for flow in flows]


def shaped_udp(src, dst, sport, dport, payload, v6, shape, port):
    flow = TcpFlow(src, dst, sport, dport, 0, v6=v6)
    packet = (link_layers(shape.get("vlans", ()), 0x86DD if v6 else 0x0800)
              / network_layers(flow, shape.get("ip_option_words", 0), shape.get("extensions", ()))
              / UDP(sport=sport, dport=dport) / Raw(payload))
    return Frame(pad(packet), port=port, expect="udp")


def flow_header_mix_cases(rounds=24):
    # Every segment of a tracked flow takes other headers than the one before it, while
    # signatures are cut across segments and the flows resend, overlap, skip ahead, send
    # far outside their window and are interleaved with fragments of their own 5-tuples
    rng = random.Random(163)
    flows = [TcpFlow(f"10.180.0.{index + 1}", "10.181.0.1", 21000 + index, 80,
                     seq=rng.getrandbits(32), port=index % 4) for index in range(8)]
    flows += [TcpFlow(f"2001:db8:18::{index + 1:x}", "2001:db8:19::1", 22000 + index, 443,
                      seq=rng.getrandbits(32), v6=True, port=index % 4) for index in range(6)]
    flows[0].seq = 0xFFFFF000
    flows[8].seq = 0xFFFFFF00
    splits = (b"SPLITSIG", b"EVILCODE", b"Zq#", b"abcab", b"XYXYXYXYXY", b"\x00\x00\x00\x01",
              b"aaaa")
    sizes = (1, 2, 3, 6, 17, 40, 64, 200, 700, 1400)
    pending = {}
    sent = {}
    frames = []
    for round_number in range(rounds):
        order = list(range(len(flows)))
        rng.shuffle(order)
        for index in order:
            flow = flows[index]
            shape = random_shape(rng, flow.v6)
            event = rng.random()
            note = f"flow {index} round {round_number}"
            kill = index == 5 and round_number == rounds - 4
            if kill or index == 5 and round_number == rounds - 3:
                event = 1.0
            if event < 0.08 and index in sent:
                seq, payload = sent[index]
                if rng.random() < 0.5:
                    payload = random_bytes(rng, len(payload), RANDOM_BYTES)
                frames.append(shaped_segment(flow, payload, seq=seq, advance=False,
                                             note=f"{note} resend", **shape))
                continue
            if event < 0.15 and ends_at(sent.get(index), flow.seq):
                seq, payload = sent[index]
                skip = rng.randrange(1, len(payload))
                payload = payload[skip:] + random_bytes(rng, rng.randrange(1, 30), RANDOM_BYTES)
                seq = (seq + skip) & WORD_MASK
                frames.append(shaped_segment(flow, payload, seq=seq, note=f"{note} overlap",
                                             **shape))
                sent[index] = (seq, payload)
                pending.pop(index, None)
                continue
            if event < 0.20:
                frames.append(fragment_of(flow, random_bytes(rng, rng.choice(sizes), RANDOM_BYTES),
                                          rng, note=f"{note} fragment"))
                continue
            if event < 0.23:
                ahead = rng.random() < 0.5
                offset = 0x40000000 if ahead else -0x40000000
                payload = random_bytes(rng, rng.choice(sizes), RANDOM_BYTES)
                seq = (flow.seq + offset) & WORD_MASK
                frames.append(shaped_segment(flow, payload, seq=seq, advance=ahead,
                                             note=f"{note} out of window", **shape))
                if ahead:
                    sent[index] = (seq, payload)
                    pending.pop(index, None)
                continue
            if event < 0.28:
                flow.seq = (flow.seq + rng.randrange(1, 3000)) & WORD_MASK

            head = pending.pop(index, b"")
            tail = b""
            if kill or rng.random() < 0.4:
                piece = b"KILLFLOW" if kill else rng.choice(splits)
                cut = rng.randrange(1, len(piece))
                tail = piece[:cut]
                pending[index] = piece[cut:]
            body = random_bytes(rng, max(0, rng.choice(sizes) - len(head) - len(tail)), RANDOM_BYTES)
            payload = head + body + tail
            sent[index] = (flow.seq, payload)
            frames.append(shaped_segment(flow, payload, note=note, **shape))

        # UDP flows with the same header shapes carry nothing across packets
        for index, v6 in enumerate((False, True)):
            src, dst = ("2001:db8:1a::1", "2001:db8:1b::1") if v6 else ("10.182.0.1", "10.183.0.1")
            piece = rng.choice((b"Zq#", b"%&@", b"~#", b"SPLI"))
            payload = random_bytes(rng, rng.choice(sizes), RANDOM_BYTES) + piece
            frame = shaped_udp(src, dst, 23000 + index, 4000, payload, v6, random_shape(rng, v6),
                               index + 2)
            frame.note = f"udp flow {index} round {round_number}"
            frames.append(frame)
    return frames


def flow_backpressure_drop_cases(count=96, rounds=8, fill=1100):
    # Drop, drop-flow, dropped-range, alert, class and MAC-error drops over flows of
    # IMIX sizes, with a burst of new flows in the middle that evicts them, so that
    # their later packets wait on record reads while egress and host writes are held
    rng = random.Random(167)
    flows = flow_group(count, 40, rng, dport=8080)
    flows += [TcpFlow(f"2001:db8:41::{index + 1:x}", "2001:db8:42::1", 24000 + index, 80,
                      seq=rng.getrandbits(32), v6=True, port=index % 4) for index in range(16)]
    sizes = [64] * 7 + [594] * 4 + [1518]
    last = {}
    pending = {}
    frames = []
    for round_number in range(rounds):
        if round_number == rounds // 2:
            frames += [minimum_segment(flow, note="evicts") for flow in flow_group(fill, 44, rng)]
        for index, flow in enumerate(flows):
            note = f"flow {index} round {round_number}"
            room = max(8, tcp_payload_room(rng.choice(sizes) - 4, flow.v6))
            event = rng.random()
            if event < 0.06 and index in last:
                seq, payload = last[index]
                frames.append(flow.segment(payload, seq=seq, advance=False, note=f"{note} resend"))
                continue
            if event < 0.09:
                bad = flow.segment(random_bytes(rng, room, RANDOM_BYTES), advance=False,
                                   note=f"{note} mac error")
                bad.mac_error = True
                bad.expect = "mac_error"
                frames.append(bad)
                continue
            if event < 0.11:
                frames.append(flow.truncated(note=f"{note} truncated"))
                continue
            head = pending.pop(index, b"")
            inside = b""
            tail = b""
            if event < 0.30:
                inside = b"Zq#"
            elif event < 0.42:
                inside = b"%&@"
            elif event < 0.52:
                piece = b"EVILCODE"
                cut = rng.randrange(1, len(piece))
                tail, pending[index] = piece[:cut], piece[cut:]
            elif event < 0.54:
                piece = b"KILLFLOW"
                cut = rng.randrange(1, len(piece))
                tail, pending[index] = piece[:cut], piece[cut:]
            body = random_bytes(rng, max(0, room - len(head) - len(inside) - len(tail)), FILLER)
            cut = rng.randrange(len(body) + 1)
            payload = head + body[:cut] + inside + body[cut:] + tail
            last[index] = (flow.seq, payload)
            frames.append(flow.segment(payload, note=note))
        frames.append(Frame(pad(ether() / ARP(pdst="10.40.0.1")), port=round_number % 4,
                            note="not ip", expect="not_ip"))
    return frames


def flow_reset_alert_cases(count=1200, fresh=1200):
    # Before the reset every packet alerts, so records are queued and in flight at the
    # reset, while the flows' second packets miss the cache and wait on held record
    # reads. After it, new flows on the same records and the old flows alert one packet
    # in four and drop one in eight.
    rng = random.Random(173)
    old = flow_group(count, 48, rng)
    before = [flow.segment(filler(rng, 4) + b"Zq#" + filler(rng, 5) + b"SPLI", note="alert, first half")
              for flow in old]
    before += [flow.segment(b"Zq#" + filler(rng, 9), note="alert, misses on its record")
               for flow in old]
    new = flow_group(fresh, 49, rng)

    def mark(index):
        return b"Zq#" if index % 4 == 1 else b"%&@" if index % 8 == 6 else b"..."

    after = [flow.segment(b"TSIG" + mark(index) + filler(rng, 9), note="new flow on a used record")
             for index, flow in enumerate(new)]
    after += [flow.segment(b"TSIG" + mark(index) + filler(rng, 9), note="old flow, new after the reset")
              for index, flow in enumerate(old)]
    after += [flow.segment(filler(rng, 12) + b"EVIL", note="new flow goes on") for flow in new[:64]]
    after += [flow.segment(b"CODE" + mark(index) + filler(rng, 9), note="split drop")
              for index, flow in enumerate(new[:64])]
    return before, after


def flow_epoch_load_cases(before=600, during=1200, after=900):
    # IMIX over 224 flows with signatures cut across segments. The second image load
    # starts once the first `before` frames are in and runs while the next `during` are
    # scanned. The last segment of every flow before the switch ends in a first half, so
    # its next segment offers a carry of the old generation.
    rng = random.Random(179)
    flows = flow_group(192, 52, rng)
    flows += [TcpFlow(f"2001:db8:53::{index + 1:x}", "2001:db8:54::1", 25000 + index, 80,
                      seq=rng.getrandbits(32), v6=True, port=index % 4) for index in range(32)]
    sizes = [64] * 7 + [594] * 4 + [1518]
    pieces = (b"SPLITSIG", b"EVILCODE", b"Zq#", b"XYXYXYXYXY", b"abcab")
    pending = {}
    frames = []

    def send(index, split_chance, note):
        flow = flows[index]
        room = max(8, tcp_payload_room(rng.choice(sizes) - 4, flow.v6))
        head = pending.pop(index, b"")
        inside = b"Zq#" if rng.random() < 0.02 else b""
        tail = b""
        if rng.random() < split_chance:
            piece = rng.choice(pieces)
            cut = rng.randrange(1, len(piece))
            tail, pending[index] = piece[:cut], piece[cut:]
        body = random_bytes(rng, max(0, room - len(head) - len(inside) - len(tail)), FILLER)
        cut = rng.randrange(len(body) + 1)
        frames.append(flow.segment(head + body[:cut] + inside + body[cut:] + tail,
                                   note=f"flow {index} {note}"))

    for _ in range(before + during - len(flows)):
        send(rng.randrange(len(flows)), 0.15, "before the switch")
    for index in range(len(flows)):
        send(index, 1.0, "last before the switch")
    for index in range(len(flows)):
        send(index, 0.15, "first after the switch")
    for _ in range(after - len(flows)):
        send(rng.randrange(len(flows)), 0.15, "after the switch")
    return frames


def flow_overload_backpressure_cases(count=512, rounds=4, fill=1100):
    # IMIX over 512 flows, then 1,100 new flows that evict them, then more rounds over
    # the same flows, each returning packet missing the cache. One packet in eight
    # alerts and one in eight drops, always whole inside the packet, so that a packet's
    # verdict does not depend on which earlier packets the overload policy took.
    rng = random.Random(181)
    flows = flow_group(count, 56, rng, dport=443)
    sizes = [64] * 7 + [594] * 4 + [1518]
    frames = []
    for round_number in range(rounds):
        if round_number == 2:
            frames += [minimum_segment(flow, note="evicts") for flow in flow_group(fill, 58, rng)]
        for index in rng.sample(range(count), count):
            flow = flows[index]
            note = f"flow {index} round {round_number}"
            if rng.random() < 0.02:
                bad = flow.segment(filler(rng, 30), advance=False, note=f"{note} mac error")
                bad.mac_error = True
                bad.expect = "mac_error"
                frames.append(bad)
                continue
            room = max(8, tcp_payload_room(rng.choice(sizes) - 4, flow.v6))
            slot = rng.randrange(8)
            inside = b"Zq#" if slot == 0 else b"%&@" if slot == 1 else b""
            body = filler(rng, room - len(inside))
            cut = rng.randrange(len(body) + 1)
            frames.append(flow.segment(body[:cut] + inside + body[cut:], note=note))
    return frames


DEEP_SHAPES_V4 = (
    {"vlans": (0x88A8, 0x8100), "ip_option_words": 10, "tcp_options": TCP_OPTION_SETS[3]},
    {"vlans": (0x8100,), "ip_option_words": 10, "tcp_options": (("NOP", None),) * 40},
    {"vlans": (), "ip_option_words": 3, "tcp_options": TCP_OPTION_SETS[4]},
)
DEEP_SHAPES_V6 = (
    {"vlans": (0x88A8, 0x8100), "extensions": EXTENSION_CHAINS[4], "tcp_options": (("NOP", None),) * 40},
    {"vlans": (0x8100,), "extensions": EXTENSION_CHAINS[3], "tcp_options": TCP_OPTION_SETS[3]},
    {"vlans": (), "extensions": EXTENSION_CHAINS[5], "tcp_options": TCP_OPTION_SETS[2]},
)


def flow_deep_bytes_cases(rounds=160):
    # Segments of one to three payload bytes behind headers of 94 to 170 bytes, back to
    # back at the line rate, so each flow's stream of signatures reaches the engines a few
    # bytes at a time from the second or third buffer cell, with carries of one to three
    # valid bytes handed between slices
    rng = random.Random(191)
    flows = [TcpFlow(f"10.190.0.{index + 1}", "10.191.0.1", 26000 + index, 80,
                     seq=rng.getrandbits(32), port=index % 4) for index in range(4)]
    flows += [TcpFlow(f"2001:db8:1c::{index + 1:x}", "2001:db8:1d::1", 26100 + index, 80,
                      seq=rng.getrandbits(32), v6=True, port=index % 4) for index in range(4)]
    words = (b"SPLITSIG", b"Zq#", b"EVILCODE", b"abcab", b"XYXYXYXYXY", b"aaaa", b"!",
             b"\x00\x00\x00\x01", b"..", b"-_:")
    streams = [b"" for _ in flows]
    frames = []
    for round_number in range(rounds):
        index = rng.randrange(len(flows))
        flow = flows[index]
        for _ in range(rng.randrange(1, 7)):
            while len(streams[index]) < 3:
                streams[index] += rng.choice(words)
            count = rng.randrange(1, 4)
            payload, streams[index] = streams[index][:count], streams[index][count:]
            shape = rng.choice(DEEP_SHAPES_V6 if flow.v6 else DEEP_SHAPES_V4)
            frames.append(shaped_segment(flow, payload, note=f"flow {index} round {round_number}",
                                         **shape))
    return frames


def imix_warm_cases(warm=2048):
    # The IMIX case behind new flows that fill the context cache with dirty records,
    # so that every IMIX flow evicts one and the DRAM sees writes and reads
    rng = random.Random(157)
    frames = [minimum_segment(flow, note="fills the cache") for flow in flow_group(warm, 30, rng)]
    return frames + imix_cases(1024, 1200, seed=23)


def rate_small_cases(count=64, rounds=64):
    # Minimum-size frames back to back over flows that stay cached, no signature
    rng = random.Random(151)
    flows = flow_group(count, 28, rng)
    return [minimum_segment(flow) for _ in range(rounds) for flow in flows]


# Rate cases

def new_flow_cases(count=4096):
    frames = []
    for index in range(count):
        src = f"10.{64 + (index >> 12)}.{(index >> 8) & 0xF}.{index & 0xFF}"
        packet = ether() / ipv4(src, "192.0.2.1") / TCP(
            sport=1024 + index, dport=80, seq=index * 1000, flags="S") / bytes(6)
        assert len(packet) == MIN_FRAME
        frames.append(Frame(packet, port=index % 4, expect="tcp"))
    return frames


def imix_cases(flow_count, packet_count, seed):
    """IMIX 7:4:1 of 64-, 594- and 1,518-byte frames, sizes counted with the FCS."""
    rng = random.Random(seed)
    flows = []
    for index in range(flow_count):
        v6 = index % 8 == 7
        src = f"2001:db8:1::{index + 1:x}" if v6 else f"10.{128 + (index >> 8)}.{index & 0xFF}.1"
        dst = "2001:db8:2::1" if v6 else "10.200.0.1"
        flows.append(TcpFlow(src, dst, 10000 + index, 80 + index % 3, seq=rng.getrandbits(32),
                             v6=v6, port=index % 4))
    sizes = [64] * 7 + [594] * 4 + [1518]
    frames = []
    for _ in range(packet_count // len(sizes)):
        rng.shuffle(sizes)
        for size in sizes:
            flow = rng.choice(flows)
            room = tcp_payload_room(size - 4, flow.v6)
            frames.append(flow.segment(random_bytes(rng, room)))
    return frames


def write_case(name, frames, written):
    path = CASES / f"{name}.pcap"
    packets = []
    for index, frame in enumerate(frames):
        packet = Ether(frame.data)
        packet.time = TIME_BASE + index / 1_000_000
        packets.append(packet)
    wrpcap(str(path), packets, linktype=1)

    # Ingress side file: port, MAC error flag and intended class of each frame, in pcap order
    lines = [f"# {name}.pcap ingress port, mac error and class, written by {SCRIPT}"]
    for frame in frames:
        assert frame.expect in CLASS_NAMES, frame.note
        note = f"  # {frame.note}" if frame.note else ""
        lines.append(f"{frame.port} {int(frame.mac_error)} {frame.expect}{note}")
    (CASES / f"{name}.ingress.txt").write_text("\n".join(lines) + "\n")
    written.append((name, len(frames)))


def write_signatures(name, signatures, port_ranges, written):
    lines = [f"# {name} signature set, written by {SCRIPT}",
             "# id hex-bytes rule-fields, then port group lo hi"]
    for sig_id, data, fields, note in signatures:
        lines.append(f"{sig_id} {data.hex()} {fields}".rstrip() + f"  # {note}")
    for group, lo, hi in port_ranges:
        lines.append(f"port {group} {lo} {hi}")
    (CASES / f"{name}.sigs").write_text("\n".join(lines) + "\n")
    written.append((f"{name}.sigs", len(signatures)))


# One signature of each case below, so that nothing else in the payloads can match
DROP_HULL_SIGNATURES = [(1, b"DROPPKT", "action=drop", "cut across two segments or whole")]
EQUAL_SEEDS_SIGNATURES = [(1, b"EVIL", "action=alert", "cut across two segments")]


def flow_drop_hull_cases(flows=8, spacing=40):
    # Each flow sends P0 ......DRO, P1 PPKT...... (dropped for DROPPKT across the cut) and
    # P2 with DROPPKT whole (dropped on its own), then resends inside the first dropped
    # segment, which a range of the latest drop alone lets through
    rng = random.Random(197)
    prefix, first, second = b"......DRO", b"PPKT......", b"..........DROPPKT....."
    streams = []
    for index in range(flows):
        seq = rng.getrandbits(32)
        if index == flows - 1:
            seq = (1 << 32) - 20
        streams.append(TcpFlow(f"10.40.0.{index + 1}", "10.40.1.1", 52000 + index, 80,
                               seq=seq, port=index % 4))

    def at(flow, base, offset):
        return (base + offset) & 0xFFFFFFFF

    frames = []
    bases = []
    for index, flow in enumerate(streams):
        base = flow.seq
        bases.append(base)
        frames.append(flow.segment(prefix, note=f"flow {index} P0, passes"))
        frames.append(flow.segment(first, note=f"flow {index} P1, dropped across the cut"))
        frames.append(flow.segment(second, note=f"flow {index} P2, dropped on its own"))
        if index == 1:
            frames.append(flow.segment(first, seq=at(flow, base, 9), advance=False,
                                       note="P1 resent before P2's verdict"))
        if index == 5:
            frames.append(flow.segment(second, seq=at(flow, base, 19), advance=False,
                                       note="P2 resent before its verdict"))
            frames.append(flow.segment(first, seq=at(flow, base, 9), advance=False,
                                       note="P1 resent right behind"))
    frames.extend(other_flows(rng, spacing, 41))

    for index, flow in enumerate(streams):
        base = bases[index]
        if index in (0, 1, 5, 7):
            frames.append(flow.segment(first, seq=at(flow, base, 9), advance=False,
                                       note=f"flow {index} P1 resent after both verdicts"))
        if index == 2:
            frames.append(flow.segment(second, seq=at(flow, base, 19), advance=False,
                                       note="P2 resent"))
            frames.append(flow.segment(first, seq=at(flow, base, 9), advance=False,
                                       note="then P1 resent"))
        if index == 3:
            frames.append(flow.segment(filler(rng, 12), note="later in order, passes"))
            frames.append(flow.segment(first, seq=at(flow, base, 9), advance=False,
                                       note="P1 resent after the later segment"))
        if index == 4:
            frames.append(flow.segment(b"abcdefgh", seq=at(flow, base, 10), advance=False,
                                       note="other bytes inside P1"))
            frames.append(flow.segment(filler(rng, 32), seq=at(flow, base, 9), advance=False,
                                       note="other bytes over P1 and P2"))
        if index == 6:
            frames.append(flow.segment(prefix, seq=base, advance=False,
                                       note="P0 resent, clear of the range"))
            frames.append(flow.segment(b"xyz", seq=at(flow, base, 6), advance=False,
                                       note="ends where the range starts"))
            frames.append(flow.segment(b"DROP", seq=at(flow, base, 15), advance=False,
                                       note="inside P1 with the signature's head"))
        if index == 7:
            frames.append(flow.segment(filler(rng, 20), seq=at(flow, base, 41), advance=False,
                                       note="starts where the range ends, passes"))
    frames.extend(other_flows(rng, spacing, 42))
    for index in (0, 3, 6):
        flow = streams[index]
        frames.append(flow.segment(first, seq=at(flow, bases[index], 9), advance=False,
                                   note=f"flow {index} P1 resent once more"))
    return frames


# Written into FLOW_SEED0 to FLOW_SEED2 alike by top_flow_equal_seeds (drawn once at random)
EQUAL_FLOW_SEED = 0x6B2F_91D4
FINGERPRINT_BITS = 13


def flow_hash(words, base):
    folded = 0
    for position, word in enumerate(words):
        folded ^= tribica_hash(word, row_seed(base, position))
    return folded


def equal_seed_groups(groups, size, src, dst, dport, base):
    """Source ports in groups whose flow hash has the same top 13 bits, a row apiece."""
    by_key = {}
    for sport in range(1024, 65536):
        value = flow_hash(index_words(src, dst, sport, dport), base)
        by_key.setdefault(value >> (32 - FINGERPRINT_BITS), []).append(sport)
    chosen = []
    rows = set()
    for key in sorted(by_key):
        row = key >> (FINGERPRINT_BITS - INDEX_ROW_BITS)
        if len(by_key[key]) >= size and row not in rows:
            rows.add(row)
            chosen.append(by_key[key][:size])
        if len(chosen) == groups:
            return chosen
    raise ValueError("too few source ports share a fingerprint")


def flow_equal_seeds_cases(groups=24, size=4, rounds=6):
    # With one seed in all three registers a flow's rows and fingerprint come from one
    # hash, so each group of four shares a row and fingerprint and its lookups keep
    # false-matching each other's records and going back to the return slots
    rng = random.Random(199)
    src, dst = "10.44.0.1", "10.44.1.1"
    flows = []
    for group in equal_seed_groups(groups, size, src, dst, 80, EQUAL_FLOW_SEED):
        for sport in group:
            flows.append(TcpFlow(src, dst, sport, 80, seq=rng.getrandbits(32),
                                 port=len(flows) % 4))
    frames = []
    for round_number in range(rounds):
        payload = b"..EV" if round_number % 2 == 0 else b"IL.."
        for index in rng.sample(range(len(flows)), len(flows)):
            frames.append(flows[index].segment(payload, note=f"flow {index} round {round_number}"))
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    CASES.mkdir(parents=True, exist_ok=True)
    written = []
    write_case("headers", header_cases(), written)
    write_case("truncated", truncated_cases(), written)
    write_case("bad_length", bad_length_cases(), written)
    write_case("too_deep", too_deep_cases(), written)
    write_case("fragments", fragment_cases(), written)
    write_case("non_l4", non_l4_cases(), written)
    write_case("split_chunk", split_chunk_cases(), written)
    write_case("overlap", overlap_cases(), written)
    write_case("short_sigs", short_signature_cases(), written)
    write_case("retransmit", retransmit_cases(), written)
    write_case("resend", resend_cases(), written)
    write_case("mac_error", mac_error_cases(), written)
    write_case("new_flows_4096", new_flow_cases(), written)
    write_case("imix_1024_flows", imix_cases(1024, 1200, seed=23), written)
    write_case("imix_8_flows", imix_cases(8, 600, seed=29), written)
    write_case("flow_tcp_cases", flow_tcp_cases(), written)
    write_case("flow_back_to_back", flow_back_to_back_cases(), written)
    write_case("flow_eight_flows", flow_eight_flow_cases(), written)
    write_case("flow_drop_flow", flow_drop_flow_cases(), written)
    write_case("flow_dropped_range", flow_dropped_range_cases(), written)
    write_case("flow_mac_error", flow_mac_error_cases(), written)
    write_case("flow_syn_carry", flow_syn_carry_cases(), written)
    write_case("flow_evict_remiss", flow_evict_cases(), written)
    before, after = flow_reset_cases()
    write_case("flow_reset_before", before, written)
    write_case("flow_reset_resume", after, written)
    write_case("flow_epoch_switch", flow_epoch_cases(), written)
    write_case("flow_split_slices", flow_split_slices_cases(), written)
    write_case("flow_truncated_options", flow_truncated_options_cases(), written)
    write_case("flow_joined_miss", flow_joined_miss_cases(), written)
    write_case("flow_twelve_jumbos", flow_twelve_jumbo_cases(), written)
    write_case("flow_new_4096_full", flow_new_4096_full_cases(), written)
    write_case("flow_timeout", flow_timeout_cases(), written)
    write_case("flow_unscanned", flow_unscanned_cases(), written)
    write_case("flow_pool_recycle", flow_pool_recycle_cases(), written)
    write_case("flow_timeout_return", flow_timeout_return_cases(), written)
    write_case("flow_random_1", flow_random_cases(1), written)
    write_case("flow_random_2", flow_random_cases(2), written)
    before, after = flow_reset_pending_cases()
    write_case("flow_reset_pending", before, written)
    write_case("flow_reset_pending_resume", after, written)
    write_case("flow_dram_slow", flow_dram_slow_cases(), written)
    write_case("flow_new_drop", flow_new_drop_cases(), written)
    write_case("flow_alert_rate", flow_alert_rate_cases(), written)
    write_case("flow_header_mix", flow_header_mix_cases(), written)
    write_case("flow_backpressure_drop", flow_backpressure_drop_cases(), written)
    before, after = flow_reset_alert_cases()
    write_case("flow_reset_alerts", before, written)
    write_case("flow_reset_alerts_resume", after, written)
    write_case("flow_epoch_load", flow_epoch_load_cases(), written)
    write_case("flow_overload_backpressure", flow_overload_backpressure_cases(), written)
    write_case("flow_deep_bytes", flow_deep_bytes_cases(), written)
    write_case("flow_row_crowd", flow_row_crowd_cases(), written)
    write_case("flow_chain_return", flow_chain_return_cases(), written)
    write_case("flow_chain_split", flow_chain_split_cases(), written)
    write_case("flow_random_3", flow_random_cases(3, packet_count=2000, bursts=(500, 1400),
                                                  shapes=True, fragments=True, overlaps=True),
               written)
    write_case("rate_small", rate_small_cases(), written)
    write_case("imix_1024_warm", imix_warm_cases(), written)
    write_case("flow_drop_hull", flow_drop_hull_cases(), written)
    write_case("flow_equal_seeds", flow_equal_seeds_cases(), written)
    write_signatures("corner", CORNER_SIGNATURES, CORNER_PORT_RANGES, written)
    write_signatures("flow", FLOW_SIGNATURES, CORNER_PORT_RANGES, written)
    write_signatures("sparse", SPARSE_SIGNATURES, [], written)
    write_signatures("chain", CHAIN_SIGNATURES, CORNER_PORT_RANGES, written)
    write_signatures("drop_hull", DROP_HULL_SIGNATURES, [], written)
    write_signatures("equal_seeds", EQUAL_SEEDS_SIGNATURES, [], written)
    for name, count in written:
        print(f"{name}: {count}")


if __name__ == "__main__":
    main()
