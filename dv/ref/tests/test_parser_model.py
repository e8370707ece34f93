"""Parser model against the intended class of every generated frame and against tshark."""

import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from ipaddress import IPv4Address, IPv6Address
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mgd_ref import parser_model  # noqa: E402
from mgd_ref.parser_model import TCP, UDP, parse  # noqa: E402
from mgd_ref.traffic import load_case  # noqa: E402

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"
PCAPS = sorted(CASES.glob("*.pcap"))
IPV4_MAPPED = 0xFFFF << 32

# Reassembly and sequence analysis would change what tshark shows for single frames
TSHARK_OPTIONS = [
    "-o", "ip.defragment:FALSE",
    "-o", "ipv6.defragment:FALSE",
    "-o", "tcp.desegment_tcp_streams:FALSE",
    "-o", "tcp.analyze_sequence_numbers:FALSE",
    "-o", "udp.try_heuristic_first:FALSE",
]


def test_cases_exist():
    names = {path.stem for path in PCAPS}
    for name in ("headers", "truncated", "bad_length", "too_deep", "fragments", "non_l4",
                 "split_chunk", "overlap", "short_sigs", "retransmit", "resend", "mac_error",
                 "new_flows_4096", "imix_1024_flows", "imix_8_flows"):
        assert name in names, f"{name}.pcap missing from {CASES}"


@pytest.mark.parametrize("pcap", PCAPS, ids=lambda path: path.stem)
def test_class_matches_intent(pcap):
    frames = load_case(pcap)
    assert frames
    wrong = []
    for frame in frames:
        assert frame.expect_class is not None, f"{pcap.name} frame {frame.index} has no class"
        descriptor = parse(frame.data, frame.mac_error)
        if descriptor.class_name != frame.expect_class:
            wrong.append(f"frame {frame.index + 1} ({frame.note}): model {descriptor.class_name}, "
                         f"intended {frame.expect_class}")
    assert not wrong, "\n".join(wrong)


def _tshark_packets(pcap):
    tshark = shutil.which("tshark")
    if tshark is None:
        pytest.fail("tshark is not installed, so the parser cross-check cannot run")
    result = subprocess.run([tshark, "-r", str(pcap), "-T", "pdml", *TSHARK_OPTIONS],
                            capture_output=True, check=True)
    root = ElementTree.fromstring(result.stdout)
    return root.findall("packet")


def _first(packet, proto_name):
    for proto in packet.iter("proto"):
        if proto.get("name") == proto_name:
            return proto
    return None


def _field(proto, name):
    for element in proto.iter("field"):
        if element.get("name") == name:
            return element
    raise AssertionError(f"tshark gave no {name}")


def _tshark_view(packet):
    """The descriptor fields that tshark decodes, or None when it finds no TCP or UDP."""
    tcp = _first(packet, "tcp")
    udp = _first(packet, "udp")
    ipv4 = _first(packet, "ip")
    ipv6 = _first(packet, "ipv6")
    if (tcp is None and udp is None) or (ipv4 is None and ipv6 is None):
        return None
    view = {}
    if ipv6 is not None and (ipv4 is None or int(ipv6.get("pos")) < int(ipv4.get("pos"))):
        view["ipv6"] = True
        view["src_ip"] = int(IPv6Address(_field(ipv6, "ipv6.src").get("show")))
        view["dst_ip"] = int(IPv6Address(_field(ipv6, "ipv6.dst").get("show")))
    else:
        view["ipv6"] = False
        view["src_ip"] = IPV4_MAPPED | int(IPv4Address(_field(ipv4, "ip.src").get("show")))
        view["dst_ip"] = IPV4_MAPPED | int(IPv4Address(_field(ipv4, "ip.dst").get("show")))
    if tcp is not None:
        view["protocol"] = 6
        view["src_port"] = int(_field(tcp, "tcp.srcport").get("show"))
        view["dst_port"] = int(_field(tcp, "tcp.dstport").get("show"))
        view["payload_offset"] = int(tcp.get("pos")) + int(_field(tcp, "tcp.hdr_len").get("show"))
        view["payload_len"] = int(_field(tcp, "tcp.len").get("show"))
        view["tcp_seq"] = int(_field(tcp, "tcp.seq_raw").get("show"))
        view["tcp_flags"] = int(_field(tcp, "tcp.flags").get("show"), 16) & 0xFF
    else:
        view["protocol"] = 17
        view["src_port"] = int(_field(udp, "udp.srcport").get("show"))
        view["dst_port"] = int(_field(udp, "udp.dstport").get("show"))
        view["payload_offset"] = int(udp.get("pos")) + 8
        view["payload_len"] = int(_field(udp, "udp.length").get("show")) - 8
    return view


@pytest.mark.parametrize("pcap", PCAPS, ids=lambda path: path.stem)
def test_fields_match_tshark(pcap):
    frames = load_case(pcap)
    packets = _tshark_packets(pcap)
    assert len(packets) == len(frames)
    compared = 0
    wrong = []
    for frame, packet in zip(frames, packets):
        descriptor = parse(frame.data, frame.mac_error)
        if descriptor.pkt_class not in (TCP, UDP):
            continue
        view = _tshark_view(packet)
        if view is None:
            wrong.append(f"frame {frame.index + 1}: model {descriptor.class_name}, tshark no L4")
            continue
        for name, value in view.items():
            if getattr(descriptor, name) != value:
                wrong.append(f"frame {frame.index + 1} ({frame.note}): {name} model "
                             f"{getattr(descriptor, name)}, tshark {value}")
        compared += 1
    assert not wrong, "\n".join(wrong)
    scanned = sum(1 for frame in frames if frame.expect_class in ("tcp", "udp"))
    assert compared == scanned


def test_runt_and_giant_are_mac_errors():
    assert parse(bytes(59)).pkt_class == parser_model.MAC_ERROR
    assert parse(bytes(9217)).pkt_class == parser_model.MAC_ERROR
    assert parse(bytes(9216)).pkt_class == parser_model.NOT_IP
    assert parse(bytes(60), mac_error=True).pkt_class == parser_model.MAC_ERROR
    assert parse(bytes(60)).pkt_class == parser_model.NOT_IP


def test_extension_past_window_is_too_deep():
    # IPv6 with a hop-by-hop header that puts the next header at byte 254
    frame = bytearray(300)
    frame[12:14] = b"\x86\xdd"
    frame[14] = 0x60
    frame[18:20] = (300 - 54).to_bytes(2, "big")
    frame[20] = 0
    frame[54] = 60
    frame[55] = (255 - 54) // 8 - 1
    assert parse(bytes(frame)).pkt_class == parser_model.TOO_DEEP
