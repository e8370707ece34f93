"""Rule qualification and the packet verdict."""

from dataclasses import dataclass, field

from .config import PORT_GROUPS, RECORD_EVENTS


@dataclass(frozen=True)
class RuleFields:
    end_min: int
    end_max: int
    protocols: int
    port_groups: int
    prio: int
    action: int
    stat_group: int


def rule_fields(bits):
    return RuleFields(bits & 0x3FFF, (bits >> 14) & 0x3FFF, (bits >> 28) & 3,
                      (bits >> 30) & 0xFFFF, (bits >> 46) & 0xFF, (bits >> 54) & 3,
                      (bits >> 56) & 0x1F)


def port_group_mask(port_ranges, src_port, dst_port):
    """port_ranges: (valid, lo, hi, group) tuples or PortRange objects."""
    mask = 0
    for port_range in port_ranges:
        if not isinstance(port_range, tuple):
            port_range = (port_range.valid, port_range.lo, port_range.hi, port_range.group)
        valid, lo, hi, group = port_range
        if valid and (lo <= src_port <= hi or lo <= dst_port <= hi):
            mask |= 1 << group
    return mask & ((1 << PORT_GROUPS) - 1)


def qualifies(rule, protocols, group_mask, end_offset):
    if not rule.protocols & protocols:
        return False
    if rule.port_groups and not rule.port_groups & group_mask:
        return False
    if rule.end_min == 0 and rule.end_max == 0:
        return True
    return rule.end_min <= end_offset <= rule.end_max


@dataclass
class Verdict:
    action: int = 0
    matched: bool = False
    prio: int = 0
    deciding_sig: int = 0
    stat_group: int = 0
    occurrences: int = 0
    qualifying: int = 0
    events: list = field(default_factory=list)

    @property
    def recorded(self):
        return len(self.events)

    @property
    def unrecorded(self):
        return self.qualifying - self.recorded


def decide(events, protocols, group_mask):
    """Events in scan order, each with sig, end_offset and rule bits."""
    verdict = Verdict(occurrences=len(events))
    best = None
    for event in events:
        rule = rule_fields(event.rule)
        if not qualifies(rule, protocols, group_mask, event.end_offset):
            continue
        verdict.qualifying += 1
        if len(verdict.events) < RECORD_EVENTS:
            verdict.events.append((event.sig, event.end_offset))
        if best is None or (rule.prio, rule.action) > best[0]:
            best = ((rule.prio, rule.action), event.sig, rule.stat_group)
    if best is not None:
        verdict.matched = True
        (verdict.prio, verdict.action), verdict.deciding_sig, verdict.stat_group = best
    return verdict
