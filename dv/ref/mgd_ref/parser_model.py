"""Packet descriptor of the parser, computed from the frame bytes by the class rules."""

from dataclasses import dataclass, field

TCP, UDP, NOT_IP, NOT_L4, FRAGMENT, TRUNCATED, BAD_LENGTH, TOO_DEEP, MAC_ERROR = range(9)
CLASS_NAMES = ("tcp", "udp", "not_ip", "not_l4", "fragment", "truncated", "bad_length",
               "too_deep", "mac_error")

MIN_FRAME = 60
MAX_FRAME = 9216
PARSE_WINDOW = 256
VLAN_TYPES = (0x8100, 0x88A8)
MAX_VLAN_TAGS = 2
MAX_IPV6_EXTENSIONS = 4
IPV6_EXTENSIONS = (0, 43, 44, 60)
IPV4_MAPPED = 0xFFFF << 32

TCP_FLAG_SYN = 0x02


@dataclass
class Descriptor:
    pkt_class: int
    pkt_len: int
    payload_offset: int = 0
    payload_len: int = 0
    src_ip: int = 0
    dst_ip: int = 0
    src_port: int = 0
    dst_port: int = 0
    protocol: int = 0
    ipv6: bool = False
    tcp_seq: int = 0
    tcp_flags: int = 0
    vlan_tags: int = 0
    extensions: list = field(default_factory=list)

    @property
    def class_name(self):
        return CLASS_NAMES[self.pkt_class]

    @property
    def scanned_class(self):
        return self.pkt_class in (TCP, UDP)

    def flow_key(self):
        return (self.ipv6, self.src_ip, self.dst_ip, self.src_port, self.dst_port, self.protocol)

    def payload(self, frame):
        return frame[self.payload_offset:self.payload_offset + self.payload_len]


class _Stop(Exception):
    def __init__(self, pkt_class):
        super().__init__(CLASS_NAMES[pkt_class])
        self.pkt_class = pkt_class


def _u16(frame, offset):
    return (frame[offset] << 8) | frame[offset + 1]


def _u32(frame, offset):
    return int.from_bytes(frame[offset:offset + 4], "big")


def parse(frame, mac_error=False):
    """Return the descriptor of one frame."""
    frame = bytes(frame)
    n = len(frame)
    # The MAC flags every frame outside its size range
    if mac_error or n < MIN_FRAME or n > MAX_FRAME:
        return Descriptor(MAC_ERROR, n)
    descriptor = Descriptor(TCP, n)
    try:
        _parse_headers(frame, descriptor)
    except _Stop as stop:
        return Descriptor(stop.pkt_class, n, vlan_tags=descriptor.vlan_tags,
                          extensions=descriptor.extensions)
    return descriptor


def _check(frame, offset, length):
    """Depth first, then truncation, for a header of length bytes at offset."""
    end = offset + length
    if end > PARSE_WINDOW:
        raise _Stop(TOO_DEEP)
    if end > len(frame):
        raise _Stop(TRUNCATED)


def _parse_headers(frame, descriptor):
    n = len(frame)

    # Ethernet and VLAN tags
    _check(frame, 0, 14)
    ethertype = _u16(frame, 12)
    offset = 14
    while ethertype in VLAN_TYPES:
        if descriptor.vlan_tags == MAX_VLAN_TAGS:
            raise _Stop(TOO_DEEP)
        _check(frame, offset, 4)
        ethertype = _u16(frame, offset + 2)
        offset += 4
        descriptor.vlan_tags += 1

    # Network layer
    if ethertype == 0x0800:
        _check(frame, offset, 20)
        if frame[offset] >> 4 != 4:
            raise _Stop(NOT_IP)
        header_len = (frame[offset] & 0xF) * 4
        if header_len < 20:
            raise _Stop(BAD_LENGTH)
        _check(frame, offset, header_len)
        total_len = _u16(frame, offset + 2)
        if total_len < header_len or offset + total_len > n:
            raise _Stop(BAD_LENGTH)
        ip_end = offset + total_len
        fragment = _u16(frame, offset + 6)
        if fragment & 0x2000 or fragment & 0x1FFF:
            raise _Stop(FRAGMENT)
        protocol = frame[offset + 9]
        descriptor.src_ip = IPV4_MAPPED | _u32(frame, offset + 12)
        descriptor.dst_ip = IPV4_MAPPED | _u32(frame, offset + 16)
        offset += header_len
    elif ethertype == 0x86DD:
        _check(frame, offset, 40)
        if frame[offset] >> 4 != 6:
            raise _Stop(NOT_IP)
        ip_end = offset + 40 + _u16(frame, offset + 4)
        if ip_end > n:
            raise _Stop(BAD_LENGTH)
        protocol = frame[offset + 6]
        descriptor.ipv6 = True
        descriptor.src_ip = int.from_bytes(frame[offset + 8:offset + 24], "big")
        descriptor.dst_ip = int.from_bytes(frame[offset + 24:offset + 40], "big")
        offset += 40
        while protocol in IPV6_EXTENSIONS:
            if len(descriptor.extensions) == MAX_IPV6_EXTENSIONS:
                raise _Stop(TOO_DEEP)
            _check(frame, offset, 8)
            length = 8 if protocol == 44 else 8 * (frame[offset + 1] + 1)
            _check(frame, offset, length)
            if offset + length > ip_end:
                raise _Stop(BAD_LENGTH)
            if protocol == 44:
                fragment = _u16(frame, offset + 2)
                if fragment >> 3 or fragment & 1:
                    raise _Stop(FRAGMENT)
            descriptor.extensions.append(protocol)
            protocol = frame[offset]
            offset += length
    else:
        raise _Stop(NOT_IP)

    descriptor.protocol = protocol

    # Transport layer
    if protocol == 6:
        _check(frame, offset, 20)
        header_len = (frame[offset + 12] >> 4) * 4
        if header_len < 20:
            raise _Stop(BAD_LENGTH)
        _check(frame, offset, header_len)
        if offset + header_len > ip_end:
            raise _Stop(BAD_LENGTH)
        descriptor.pkt_class = TCP
        descriptor.tcp_seq = _u32(frame, offset + 4)
        descriptor.tcp_flags = frame[offset + 13]
    elif protocol == 17:
        header_len = 8
        _check(frame, offset, header_len)
        if offset + header_len > ip_end or _u16(frame, offset + 4) != ip_end - offset:
            raise _Stop(BAD_LENGTH)
        descriptor.pkt_class = UDP
    else:
        raise _Stop(NOT_L4)

    descriptor.src_port = _u16(frame, offset)
    descriptor.dst_port = _u16(frame, offset + 2)
    descriptor.payload_offset = offset + header_len
    descriptor.payload_len = ip_end - descriptor.payload_offset
