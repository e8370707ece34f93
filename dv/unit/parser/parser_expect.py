"""Descriptor expected from the parser for one frame, written from the packet class rules."""

from dataclasses import dataclass

CLASS_TCP, CLASS_UDP, CLASS_NOT_IP, CLASS_NOT_L4, CLASS_FRAGMENT = 0, 1, 2, 3, 4
CLASS_TRUNCATED, CLASS_BAD_LENGTH, CLASS_TOO_DEEP, CLASS_MAC_ERROR = 5, 6, 7, 8

WINDOW = 256
MIN_FRAME = 60
MAX_FRAME = 9216
LENGTH_LIMIT = (1 << 14) - 1
VLAN_TYPES = (0x8100, 0x88A8)
EXTENSIONS = (0, 43, 44, 60)
IPV4_MAPPED = 0xFFFF << 32


@dataclass
class Descriptor:
    pkt_class: int = CLASS_NOT_IP
    pkt_len: int = 0
    src_ip: int = 0
    dst_ip: int = 0
    src_port: int = 0
    dst_port: int = 0
    protocol: int = 0
    ipv6: int = 0
    payload_offset: int = 0
    payload_len: int = 0
    tcp_seq: int = 0
    tcp_flags: int = 0


class Stop(Exception):
    def __init__(self, pkt_class):
        super().__init__(pkt_class)
        self.pkt_class = pkt_class


def parse(frame, mac_error=False):
    """Return the Descriptor the parser issues for these frame bytes."""
    n = len(frame)
    desc = Descriptor(pkt_len=min(n, LENGTH_LIMIT))
    try:
        walk(frame, n, desc)
    except Stop as stop:
        desc.pkt_class = stop.pkt_class
    if mac_error or n < MIN_FRAME or n > MAX_FRAME:
        desc.pkt_class = CLASS_MAC_ERROR
    if desc.pkt_class not in (CLASS_TCP, CLASS_UDP):
        return Descriptor(pkt_class=desc.pkt_class, pkt_len=desc.pkt_len)
    if desc.pkt_class != CLASS_TCP:
        desc.tcp_seq = desc.tcp_flags = 0
    return desc


def check(end, n):
    """Depth first, then truncation, for a header ending at byte end."""
    if end > WINDOW:
        raise Stop(CLASS_TOO_DEEP)
    if end > n:
        raise Stop(CLASS_TRUNCATED)


def u16(frame, at):
    return int.from_bytes(frame[at:at + 2], "big")


def walk(frame, n, desc):
    # Ethernet and up to two VLAN tags
    offset = 14
    check(offset, n)
    ethertype = u16(frame, 12)
    tags = 0
    while ethertype in VLAN_TYPES:
        if tags == 2:
            raise Stop(CLASS_TOO_DEEP)
        check(offset + 4, n)
        ethertype = u16(frame, offset + 2)
        offset += 4
        tags += 1

    if ethertype == 0x0800:
        l4, end, protocol = ipv4(frame, n, offset, desc)
    elif ethertype == 0x86DD:
        l4, end, protocol = ipv6(frame, n, offset, desc)
    else:
        raise Stop(CLASS_NOT_IP)

    if protocol == 6:
        tcp(frame, n, l4, end, desc)
    elif protocol == 17:
        udp(frame, n, l4, end, desc)
    else:
        raise Stop(CLASS_NOT_L4)


def ipv4(frame, n, offset, desc):
    check(offset + 20, n)
    if frame[offset] >> 4 != 4:
        raise Stop(CLASS_NOT_IP)
    desc.src_ip = IPV4_MAPPED | int.from_bytes(frame[offset + 12:offset + 16], "big")
    desc.dst_ip = IPV4_MAPPED | int.from_bytes(frame[offset + 16:offset + 20], "big")
    desc.protocol = frame[offset + 9]
    header_len = (frame[offset] & 0xF) * 4
    if header_len < 20:
        raise Stop(CLASS_BAD_LENGTH)
    check(offset + header_len, n)
    total = u16(frame, offset + 2)
    if total < header_len or offset + total > n:
        raise Stop(CLASS_BAD_LENGTH)
    flags_fragment = u16(frame, offset + 6)
    if flags_fragment & 0x2000 or flags_fragment & 0x1FFF:
        raise Stop(CLASS_FRAGMENT)
    return offset + header_len, offset + total, desc.protocol


def ipv6(frame, n, offset, desc):
    check(offset + 40, n)
    if frame[offset] >> 4 != 6:
        raise Stop(CLASS_NOT_IP)
    desc.ipv6 = 1
    desc.src_ip = int.from_bytes(frame[offset + 8:offset + 24], "big")
    desc.dst_ip = int.from_bytes(frame[offset + 24:offset + 40], "big")
    next_header = frame[offset + 6]
    desc.protocol = next_header
    end = offset + 40 + u16(frame, offset + 4)
    if end > n:
        raise Stop(CLASS_BAD_LENGTH)
    offset += 40
    count = 0
    while next_header in EXTENSIONS:
        if count == 4:
            raise Stop(CLASS_TOO_DEEP)
        count += 1
        check(offset + 8, n)
        length = 8 if next_header == 44 else 8 * (frame[offset + 1] + 1)
        check(offset + length, n)
        if offset + length > end:
            raise Stop(CLASS_BAD_LENGTH)
        header_next = frame[offset]
        if next_header == 44:
            fragment = u16(frame, offset + 2)
            desc.protocol = header_next
            if fragment & 0xFFF8 or fragment & 1:
                raise Stop(CLASS_FRAGMENT)
        next_header = header_next
        desc.protocol = next_header
        offset += length
    return offset, end, next_header


def tcp(frame, n, offset, end, desc):
    check(offset + 20, n)
    header_len = (frame[offset + 12] >> 4) * 4
    if header_len < 20:
        raise Stop(CLASS_BAD_LENGTH)
    check(offset + header_len, n)
    if offset + header_len > end:
        raise Stop(CLASS_BAD_LENGTH)
    desc.pkt_class = CLASS_TCP
    desc.src_port = u16(frame, offset)
    desc.dst_port = u16(frame, offset + 2)
    desc.tcp_seq = int.from_bytes(frame[offset + 4:offset + 8], "big")
    desc.tcp_flags = frame[offset + 13]
    desc.payload_offset = offset + header_len
    desc.payload_len = end - desc.payload_offset


def udp(frame, n, offset, end, desc):
    check(offset + 8, n)
    if offset + 8 > end or u16(frame, offset + 4) != end - offset:
        raise Stop(CLASS_BAD_LENGTH)
    desc.pkt_class = CLASS_UDP
    desc.src_port = u16(frame, offset)
    desc.dst_port = u16(frame, offset + 2)
    desc.payload_offset = offset + 8
    desc.payload_len = end - desc.payload_offset
