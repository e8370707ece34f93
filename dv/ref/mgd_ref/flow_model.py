"""Flow state per 5-tuple: TCP sequence cases, carried stream and drop-flow flag."""

from dataclasses import dataclass, field

from .parser_model import TCP, UDP

SEQ_MOD = 1 << 32
TCP_SYN = 0x02

# Longest signature, so the carried history needs at most this many bytes less one
MAX_SIGNATURE = 128

IN_ORDER, GAP, RETRANSMISSION, OVERLAP, FIRST = "in_order", "gap", "retransmission", "overlap", "first"

# Scan, carry-in and carry-out of each TCP case
CASE_TABLE = {
    IN_ORDER: (True, True, True),
    GAP: (True, False, True),
    RETRANSMISSION: (True, False, False),
    OVERLAP: (True, False, True),
    FIRST: (True, False, True),
}


def seq_diff(a, b):
    """a - b in TCP serial arithmetic, as a signed number."""
    diff = (a - b) % SEQ_MOD
    return diff - SEQ_MOD if diff >= SEQ_MOD // 2 else diff


@dataclass
class FlowState:
    flow_id: int
    expected_seq: int | None = None
    history: bytes = b""
    drop_flow: bool = False
    packets: int = 0


@dataclass
class FlowDecision:
    flow_id: int
    case: str | None
    carry_in: bytes
    carry_out: bool
    drop_flow: bool


@dataclass
class FlowModel:
    """Flow lookups in arrival order.

    With tracking off every packet is its own flow, nothing is carried and no order is
    kept, which is the block's behaviour until the flow tracker is built.
    """

    tracking: bool = True
    syn_takes_sequence: bool = False
    flows: dict = field(default_factory=dict)
    counts: dict = field(default_factory=lambda: {GAP: 0, RETRANSMISSION: 0, OVERLAP: 0})
    next_flow_id: int = 0

    def _flow(self, key):
        if not self.tracking:
            key = ("packet", self.next_flow_id)
        state = self.flows.get(key)
        if state is None:
            state = FlowState(self.next_flow_id)
            self.next_flow_id += 1
            self.flows[key] = state
        return state

    def lookup(self, descriptor, payload):
        """Classify one scanned-class packet and return what its scan gets."""
        if descriptor.pkt_class not in (TCP, UDP):
            raise ValueError("only TCP and UDP packets reach the flow table")
        state = self._flow(descriptor.flow_key())
        state.packets += 1
        if descriptor.pkt_class == UDP or not self.tracking:
            return FlowDecision(state.flow_id, None, b"", False, state.drop_flow)

        case = self._tcp_case(state, descriptor)
        _, carry_in, carry_out = CASE_TABLE[case]
        carried = state.history if carry_in else b""
        if case != RETRANSMISSION:
            advance = len(payload)
            if self.syn_takes_sequence and descriptor.tcp_flags & TCP_SYN:
                advance += 1
            state.expected_seq = (descriptor.tcp_seq + advance) % SEQ_MOD
        if case in self.counts:
            self.counts[case] += 1
        if carry_out:
            state.history = (carried + payload)[-(MAX_SIGNATURE - 1):]
        return FlowDecision(state.flow_id, case, carried, carry_out, state.drop_flow)

    def _tcp_case(self, state, descriptor):
        if state.expected_seq is None or descriptor.tcp_flags & TCP_SYN:
            return FIRST
        start = seq_diff(descriptor.tcp_seq, state.expected_seq)
        if start == 0:
            return IN_ORDER
        if start > 0:
            return GAP
        end = start + descriptor.payload_len
        if end <= 0:
            return RETRANSMISSION
        return OVERLAP

    def complete(self, flow_id, drop_flow):
        """Apply a packet's verdict to its flow."""
        if not drop_flow or not self.tracking:
            return
        for state in self.flows.values():
            if state.flow_id == flow_id:
                state.drop_flow = True
                return
