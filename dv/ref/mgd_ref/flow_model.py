"""Flow state per 5-tuple: TCP sequence cases, carry, drop-flow and the dropped range."""

from dataclasses import dataclass, field

from .parser_model import TCP, UDP

SEQ_MOD = 1 << 32
TCP_SYN = 0x02

# Longest signature, so the carried history needs at most this many bytes less one
MAX_SIGNATURE = 128
CARRY_BYTES = 3

IN_ORDER, GAP, RETRANSMISSION, OVERLAP, FIRST = "in_order", "gap", "retransmission", "overlap", "first"

# Carry-in and carry-out of each TCP case; every case is scanned
CASE_TABLE = {
    IN_ORDER: (True, True),
    GAP: (False, True),
    RETRANSMISSION: (False, False),
    OVERLAP: (False, True),
    FIRST: (False, True),
}

# Final outcome of a completion
PASSED, DROP_FLOW_FLAG, DROPPED_RANGE = "passed", "drop_flow_flag", "dropped_range"

ACTION_PASS, ACTION_ALERT, ACTION_DROP, ACTION_DROP_FLOW = range(4)


def seq_diff(a, b):
    """a - b in TCP serial arithmetic, as a signed number."""
    diff = (a - b) % SEQ_MOD
    return diff - SEQ_MOD if diff >= SEQ_MOD // 2 else diff


def ranges_overlap(start_a, length_a, start_b, length_b):
    if length_a == 0 or length_b == 0:
        return False
    return (start_a - start_b) % SEQ_MOD < length_b or (start_b - start_a) % SEQ_MOD < length_a


def seq_earlier(a, b):
    """a comes before b: bit 31 of a - b is set."""
    return (a - b) % SEQ_MOD >= SEQ_MOD // 2


def overlaps_dropped_range(seq, length, dropped_range):
    """[seq, seq + length) meets the dropped range [start, end)."""
    start, end = dropped_range
    return ranges_overlap(seq, length, start, (end - start) % SEQ_MOD)


def grow_dropped_range(dropped_range, seq, length):
    """The hull of the dropped range and a newly dropped segment.

    A hull of 2^31 bytes or more cannot be ordered by sequence number, so it is given
    up for the new segment alone.
    """
    segment_end = (seq + length) % SEQ_MOD
    if dropped_range is None:
        return seq, segment_end
    start, end = dropped_range
    if seq_earlier(seq, start):
        start = seq
    if seq_earlier(end, segment_end):
        end = segment_end
    if (end - start) % SEQ_MOD >= SEQ_MOD // 2:
        return seq, segment_end
    return start, end


@dataclass
class FlowState:
    flow_id: int
    tcp_valid: bool = False
    expected_seq: int = 0

    # In-order stream since the carry chain began, with the carry's tags
    history: bytes = b""
    carry_valid: bool = False
    carry_seq: int = 0
    carry_generation: int = 0

    drop_flow: bool = False

    # Start and end (first number after it) of every segment dropped for its verdict
    dropped_range: tuple | None = None
    packets: int = 0

    @property
    def carry_byte_count(self):
        return min(CARRY_BYTES, len(self.history)) if self.carry_valid else 0


@dataclass
class FlowDecision:
    flow_id: int
    case: str | None
    carry_in: bytes
    carry_out: bool
    drop_flow: bool
    scanned: bool = True
    is_tcp: bool = False
    seq: int = 0
    length: int = 0
    carry_refused: bool = False


@dataclass
class FlowModel:
    """Flow lookups and completions in arrival order.

    With tracking off every packet is its own flow, nothing is carried and no order is
    kept, which is the block's behaviour without the flow tracker.
    """

    tracking: bool = True
    records: int | None = None
    free_list: int | None = None
    flows: dict = field(default_factory=dict)
    records_in_use: int = 0
    displaced: bool = False
    sweep_freed: int = 0
    by_id: dict = field(default_factory=dict)
    counts: dict = field(default_factory=lambda: {GAP: 0, RETRANSMISSION: 0, OVERLAP: 0,
                                                  FIRST: 0, IN_ORDER: 0})
    lookups: int = 0
    new_flows: int = 0
    collisions: int = 0
    timeouts: int = 0
    timed_out: set = field(default_factory=set)
    stale_restarts: int = 0
    stale: set = field(default_factory=set)
    swept_keys: set = field(default_factory=set)
    carry_refusals: int = 0
    drop_flow_drops: int = 0
    dropped_range_drops: int = 0
    next_flow_id: int = 0

    def reset(self):
        """A reset of the block: every flow is forgotten, counters start at zero."""
        self.__init__(tracking=self.tracking, records=self.records, free_list=self.free_list)

    def expire(self):
        """Every flow has been idle past the timeout, and restarts when it comes back."""
        self.timed_out = set(self.flows)

    def mark_stale(self, key):
        """The flow's record was last written back with an error response.

        Its next lookup restarts the flow in place, as a timeout does, and is counted
        apart from new flows and timeouts.
        """
        if key in self.flows:
            self.stale.add(key)

    def sweep(self, keys=None):
        """The table sweep frees the records of idle flows (all of them by default).

        A freed flow leaves the index and its record goes back to the pool, so its next
        packet is a new flow. Returns the number of index entries freed.
        """
        if keys is None:
            freed = self.records_in_use
            self.swept_keys |= set(self.flows)
            self.flows.clear()
            self.timed_out.clear()
            self.records_in_use = 0
        else:
            # Which flow a displacement took over depends on the hashes, so the model
            # can name the freed flows only while none was displaced
            if self.displaced:
                raise ValueError("flows were displaced, so the swept flows are unknown")
            freed = 0
            for key in keys:
                if self.flows.pop(key, None) is not None:
                    self.swept_keys.add(key)
                    self.timed_out.discard(key)
                    self.records_in_use -= 1
                    freed += 1
        self.sweep_freed += freed
        return freed

    def sweep_freed_range(self):
        """Bounds of the index entries that the table sweep frees, as arrival order fixes them.

        Freed records wait in a free list, and the sweep frees nothing while it is full, so
        of the flows that went idle it may leave some in the index until new flows take
        records out of the list. It must free at least what the list holds at once and
        what new flows needed beyond the pool, since no flow was displaced.
        """
        high = self.sweep_freed
        if self.free_list is None or self.records is None:
            return high, high
        needed = max(0, self.new_flows - self.collisions - self.records)
        return min(high, max(self.free_list, needed)), high

    def _flow(self, key):
        if not self.tracking:
            key = ("packet", self.next_flow_id)
        state = self.flows.get(key)
        if state is not None and key in self.stale:
            self.stale.discard(key)
            self.timed_out.discard(key)
            state = FlowState(state.flow_id)
            self.flows[key] = state
            self.by_id[state.flow_id] = state
            self.stale_restarts += 1
        if state is not None and key in self.timed_out:
            self.timed_out.discard(key)
            state = FlowState(state.flow_id)
            self.flows[key] = state
            self.by_id[state.flow_id] = state
            self.timeouts += 1
        if state is None:
            state = FlowState(self.next_flow_id)
            self.next_flow_id += 1
            self.flows[key] = state
            self.by_id[state.flow_id] = state
            self.new_flows += 1

            # Once the pool is empty every new flow takes over an idle flow's record.
            # The cases never send on a displaced flow.
            if self.tracking:
                if self.records is None or self.records_in_use < self.records:
                    self.records_in_use += 1
                else:
                    self.collisions += 1
                    self.displaced = True
        return state

    def _state(self, flow_id):
        return self.by_id[flow_id]

    def lookup(self, descriptor, payload, scanned=True, image_generation=1):
        """Classify one TCP or UDP packet and return what its scan gets.

        An unscanned packet (overload policy, no image) still takes its flow's order and
        drop-flow, but leaves the sequence and carry alone.
        """
        if descriptor.pkt_class not in (TCP, UDP):
            raise ValueError("only TCP and UDP packets reach the flow table")
        state = self._flow(descriptor.flow_key())
        state.packets += 1
        self.lookups += 1
        is_tcp = descriptor.pkt_class == TCP
        decision = FlowDecision(state.flow_id, None, b"", False, state.drop_flow, scanned,
                                is_tcp and self.tracking, descriptor.tcp_seq, len(payload))
        if not is_tcp or not self.tracking or not scanned:
            return decision

        case = self._tcp_case(state, descriptor)
        carry_in, carry_out = CASE_TABLE[case]
        self.counts[case] += 1
        decision.case = case
        decision.carry_out = carry_out

        # The engine refuses a carry whose tags do not match, and starts at the root
        carried = b""
        if carry_in and state.carry_valid:
            if state.carry_seq == descriptor.tcp_seq and state.carry_generation == image_generation:
                carried = state.history
            else:
                decision.carry_refused = True
                self.carry_refusals += 1
        decision.carry_in = carried

        if case != RETRANSMISSION:
            advance = len(payload) + (1 if descriptor.tcp_flags & TCP_SYN else 0)
            state.expected_seq = (descriptor.tcp_seq + advance) % SEQ_MOD
            state.tcp_valid = True
        if carry_out:
            state.history = (carried + payload)[-(MAX_SIGNATURE - 1):]
            state.carry_valid = True
            state.carry_seq = state.expected_seq
            state.carry_generation = image_generation
        return decision

    def _tcp_case(self, state, descriptor):
        if not state.tcp_valid or descriptor.tcp_flags & TCP_SYN:
            return FIRST
        start = seq_diff(descriptor.tcp_seq, state.expected_seq)
        if start == 0:
            return IN_ORDER
        if start > 0:
            return GAP
        if start + descriptor.payload_len <= 0:
            return RETRANSMISSION
        return OVERLAP

    def complete(self, decision, action=ACTION_PASS, dropped=False):
        """Apply a packet's scan verdict to its flow, in flow order.

        Returns PASSED, or the reason the flow drops the packet. The flag and the range
        are counted only where they turn the packet into a drop, so a packet that its own
        verdict or an earlier check (dropped) already drops is counted once, elsewhere.
        """
        if not self.tracking:
            return PASSED
        state = self._state(decision.flow_id)
        outcome = PASSED
        if state.drop_flow:
            outcome = DROP_FLOW_FLAG
        elif (decision.is_tcp and state.dropped_range is not None
              and overlaps_dropped_range(decision.seq, decision.length, state.dropped_range)):
            outcome = DROPPED_RANGE
        if not dropped and action not in (ACTION_DROP, ACTION_DROP_FLOW):
            if outcome == DROP_FLOW_FLAG:
                self.drop_flow_drops += 1
            elif outcome == DROPPED_RANGE:
                self.dropped_range_drops += 1
        if action == ACTION_DROP_FLOW:
            state.drop_flow = True
        if (decision.is_tcp and not dropped and action in (ACTION_DROP, ACTION_DROP_FLOW)
                and decision.length):
            state.dropped_range = grow_dropped_range(state.dropped_range, decision.seq,
                                                     decision.length)
        return outcome
