"""Rule qualification and verdict reduction."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mgd_ref import config, verdict  # noqa: E402
from mgd_ref.compiler import PortRange, Rule, Signature, rule_bits  # noqa: E402
from mgd_ref.matcher import Event, find_events  # noqa: E402

TCP, UDP = config.PROTO_TCP, config.PROTO_UDP


def event(sig, end, rule=Rule(), length=4, step=None):
    bits = rule_bits(Signature(sig, b"x" * length, rule))
    return Event(end if step is None else step, 6, sig, end, bits)


def test_rule_bits_round_trip():
    rule = Rule(offset=3, depth=40, protocols=UDP, port_groups=0x8001, prio=200, action=3,
                stat_group=31)
    fields = verdict.rule_fields(rule_bits(Signature(1, b"abcde", rule)))
    assert fields == verdict.RuleFields(8, 43, UDP, 0x8001, 200, 3, 31)
    assert verdict.rule_fields(rule_bits(Signature(1, b"abcde"))).end_max == 0


def test_port_group_mask():
    ranges = [PortRange(0, 80, 80), PortRange(3, 1000, 2000), PortRange(5, 1, 65535, valid=0),
              PortRange(15, 65535, 65535)]
    assert verdict.port_group_mask(ranges, 80, 5) == 1
    assert verdict.port_group_mask(ranges, 5, 1000) == 1 << 3
    assert verdict.port_group_mask(ranges, 2000, 80) == 1 | 1 << 3
    assert verdict.port_group_mask(ranges, 2001, 79) == 0
    assert verdict.port_group_mask(ranges, 65535, 0) == 1 << 15


def test_window_bounds():
    rule = verdict.rule_fields(rule_bits(Signature(0, b"abcd", Rule(offset=10, depth=20))))
    assert (rule.end_min, rule.end_max) == (14, 30)
    outcomes = [verdict.qualifies(rule, TCP, 0, end) for end in (13, 14, 30, 31)]
    assert outcomes == [False, True, True, False]
    # An occurrence that began in an earlier segment ends below its length
    rule = verdict.rule_fields(rule_bits(Signature(0, b"abcd", Rule(offset=0, depth=100))))
    assert not verdict.qualifies(rule, TCP, 0, 3) and verdict.qualifies(rule, TCP, 0, 4)
    closed_never = verdict.rule_fields(rule_bits(Signature(0, b"ab", Rule(offset=5, depth=0))))
    assert not any(verdict.qualifies(closed_never, TCP, 0, end) for end in range(1, 100))


def test_protocol_and_groups():
    tcp_only = verdict.rule_fields(rule_bits(Signature(0, b"a", Rule(protocols=TCP))))
    assert verdict.qualifies(tcp_only, TCP, 0, 1) and not verdict.qualifies(tcp_only, UDP, 0, 1)
    grouped = verdict.rule_fields(rule_bits(Signature(0, b"a", Rule(port_groups=0b110))))
    assert not verdict.qualifies(grouped, TCP, 0b001, 1)
    assert verdict.qualifies(grouped, TCP, 0b100, 1)


def test_priority_then_action_then_scan_order():
    events = [event(1, 5, Rule(prio=3, action=1, stat_group=1)),
              event(2, 6, Rule(prio=3, action=2, stat_group=2)),
              event(3, 7, Rule(prio=3, action=2, stat_group=3)),
              event(4, 8, Rule(prio=2, action=3, stat_group=4))]
    result = verdict.decide(events, TCP, 0)
    assert (result.action, result.prio, result.deciding_sig, result.stat_group) == (2, 3, 2, 2)
    assert result.matched and result.qualifying == 4 and result.occurrences == 4
    events.append(event(5, 9, Rule(prio=4, action=0, stat_group=9)))
    result = verdict.decide(events, TCP, 0)
    assert (result.action, result.deciding_sig, result.stat_group) == (0, 5, 9)


def test_no_qualifying_event_passes():
    result = verdict.decide([event(1, 5, Rule(protocols=UDP, action=3))], TCP, 0)
    assert not result.matched and result.action == config.ACTION_PASS
    assert result.occurrences == 1 and result.qualifying == 0 and result.events == []


def test_record_keeps_first_sixteen():
    signatures = [Signature(0, b"\x00", Rule(prio=1, action=1)),
                  Signature(1, b"DROPME!", Rule(prio=200, action=2, stat_group=7)),
                  Signature(2, b"\x00\x00", Rule(protocols=UDP))]
    payload = bytes(1000) + b"DROPME!"
    events = find_events(signatures, payload)
    result = verdict.decide(events, TCP, 0)
    assert result.occurrences == 1000 + 999 + 1
    assert result.qualifying == 1001 and result.recorded == 16 and result.unrecorded == 985
    assert result.events == [(0, end) for end in range(1, 17)]
    assert (result.action, result.deciding_sig, result.stat_group) == (2, 1, 7)


def test_scan_order_decides_a_tie_between_kinds():
    """At one step a suffix signature comes before a whole-chunk one, 4-byte signatures included."""
    rule = Rule(prio=5, action=2)
    signatures = [Signature(1, b"WXYZ", rule), Signature(7, b"STUVW", rule), Signature(3, b"W", rule)]
    events = find_events(signatures, b"STUVWXYZ")
    assert [(e.step, e.kind, e.sig) for e in events] == [(4, 0, 3), (4, 3, 7), (4, 6, 1)]
    result = verdict.decide(events, TCP, 0)
    assert result.deciding_sig == 3 and [sig for sig, _ in result.events] == [3, 7, 1]
