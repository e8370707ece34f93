"""Brute-force matcher by plain byte search, and the carry rules between packets."""

from dataclasses import dataclass, field

from .compiler import rule_bits, signature_kind, step_offset

SEQ_MASK = 0xFFFFFFFF
HISTORY_BYTES = 127


@dataclass(frozen=True, order=True)
class Event:
    step: int
    kind: int
    sig: int
    end_offset: int
    rule: int = field(compare=False)


def find_events(signatures, stream, carried=0, history=b""):
    """Every occurrence that ends past the carried bytes, in scan order, by plain byte search.

    history is the flow's in-order stream before the carried bytes, so that an
    occurrence that began packets ago is found as the carried chain state finds it."""
    text = history + stream
    skip = len(history) + carried
    events = []
    for signature in signatures:
        pattern = signature.pattern
        length = len(pattern)
        rule = rule_bits(signature)
        kind = signature_kind(length)
        back = step_offset(length)
        start = text.find(pattern)
        while start >= 0:
            end = start + length
            if end > skip:
                events.append(Event(end - len(history) - back, kind, signature.sig_id, end - skip, rule))
            start = text.find(pattern, start + 1)
    events.sort()
    return events


@dataclass
class Carry:
    """Carry of a flow. data holds the valid bytes only (0 to 3), and lanes the
    (state, chunk ID) of each alignment, None for the root and for no chunk."""

    data: bytes = b""
    lanes: list = field(default_factory=list)
    next_seq: int = 0
    image_gen: int = 0
    valid: int = 1
    # Model only: the flow's stream since its lanes last started at the root
    history: bytes = b""

    @property
    def byte_count(self):
        return len(self.data)


def lane_walk(tables, stream, lanes_in):
    """Per lane, the longest chain state ending at its last whole chunk, found by
    trying every chunk suffix of the lane's input against the compiler's state list."""
    lanes_out = []
    for lane in range(4):
        state, chunk_id = lanes_in[lane]
        history = tables.state_chunks[state] if state is not None else ()
        for position in range(lane, len(stream) - 3, 4):
            piece = stream[position:position + 4]
            chunk_id = tables.chunk_ids.get(piece)
            grown = history + (piece,)
            history = ()
            for start in range(len(grown)):
                if grown[start:] in tables.states:
                    history = grown[start:]
                    break
        lanes_out.append((tables.states[history] if history else None, chunk_id))
    return lanes_out


@dataclass
class PacketResult:
    events: list
    carry_out: Carry
    accepted: bool
    mismatch: bool
    stream: bytes
    carried: int
    lanes_in: list


def scan_packet(tables, payload, seq=0, carry_in=None, image_gen=0, signatures=None):
    """Events and carry-out of one packet under the carry rules."""
    offered = carry_in is not None and carry_in.valid
    accepted = offered and carry_in.next_seq == seq and carry_in.image_gen == image_gen
    carried = carry_in.data[-3:] if accepted else b""
    history = carry_in.history[:len(carry_in.history) - len(carried)] if accepted else b""
    stream = carried + payload
    start = (seq - len(carried)) & SEQ_MASK
    lanes_in = [carry_in.lanes[(start + lane) % 4] if accepted else (None, None)
                for lane in range(4)]
    events = find_events(signatures if signatures is not None else tables.signatures, stream,
                         len(carried), history)
    lanes_out = lane_walk(tables, stream, lanes_in)
    by_alignment = [None] * 4
    for lane in range(4):
        by_alignment[(start + lane) % 4] = lanes_out[lane]
    carry_out = Carry(stream[-3:], by_alignment, (seq + len(payload)) & SEQ_MASK, image_gen,
                      history=(history + stream)[-HISTORY_BYTES:])
    return PacketResult(events, carry_out, accepted, offered and not accepted, stream, len(carried),
                        lanes_in)


# Payloads for tests

PAYLOAD_STYLES = ("random", "text", "signatures", "candidate")
TEXT_BYTES = bytes(range(0x20, 0x7F))


def make_payload(rng, signatures, length, style):
    """random bytes, plain text, signatures glued with small edits, or all-candidate
    (every window a stored chunk, from the longest periodic signature, else the first chunk)."""
    if style == "random":
        return bytes(rng.randrange(256) for _ in range(length))
    if style == "text":
        return bytes(rng.choice(TEXT_BYTES) for _ in range(length))
    patterns = [s.pattern for s in signatures]
    if style == "candidate":
        runs = [p for p in patterns if len(p) >= 4 and len(set(p)) == 1]
        unit = max(runs, key=len)[:1] if runs else next((p[:4] for p in patterns if len(p) >= 4), b"\0")
        return (unit * (length // len(unit) + 1))[:length]
    alphabet = bytes(sorted(set(b"".join(patterns)))) or b"\0"
    out = bytearray()
    while len(out) < length:
        roll = rng.random()
        if roll < 0.6 and patterns:
            piece = bytearray(rng.choice(patterns))
            if rng.random() < 0.3:
                piece[rng.randrange(len(piece))] = rng.choice(alphabet)
            if rng.random() < 0.3:
                piece = piece[:rng.randrange(1, len(piece) + 1)]
            out += piece
        else:
            out += bytes(rng.choice(alphabet) for _ in range(rng.randrange(1, 6)))
    return bytes(out[:length])
