"""Flow model TCP cases on the retransmission and resend pcaps and on small streams."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mgd_ref.flow_model import (ACTION_DROP, ACTION_DROP_FLOW, ACTION_PASS,  # noqa: E402
                                DROP_FLOW_FLAG, DROPPED_RANGE, FIRST, GAP, IN_ORDER,
                                OVERLAP, PASSED, RETRANSMISSION, FlowModel,
                                grow_dropped_range, overlaps_dropped_range,
                                ranges_overlap)
from mgd_ref.parser_model import TCP, Descriptor, parse  # noqa: E402
from mgd_ref.traffic import load_case  # noqa: E402

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"


def run_case(name, model):
    decisions = []
    for frame in load_case(CASES / f"{name}.pcap"):
        descriptor = parse(frame.data, frame.mac_error)
        if not descriptor.scanned_class:
            continue
        decisions.append(model.lookup(descriptor, descriptor.payload(frame.data)))
    return decisions


def test_retransmission_cases():
    model = FlowModel()
    decisions = run_case("retransmit", model)
    assert [d.case for d in decisions] == [FIRST, IN_ORDER, RETRANSMISSION, IN_ORDER,
                                           RETRANSMISSION, IN_ORDER, OVERLAP]
    assert len({d.flow_id for d in decisions}) == 1
    assert decisions[1].carry_in.endswith(b"RETRA")
    # The in-order segment after a retransmission gets the carry of the original stream
    assert not decisions[3].carry_in.endswith(b"RETRA")
    assert decisions[2].carry_in == b"" and not decisions[2].carry_out
    assert decisions[6].carry_in == b""
    assert (model.counts[GAP], model.counts[RETRANSMISSION], model.counts[OVERLAP]) == (0, 2, 1)


def test_resend_after_loss():
    model = FlowModel()
    decisions = run_case("resend", model)
    assert [d.case for d in decisions] == [FIRST, GAP, RETRANSMISSION, IN_ORDER]
    assert decisions[3].carry_in.endswith(b"GAP")
    assert (model.counts[GAP], model.counts[RETRANSMISSION], model.counts[OVERLAP]) == (1, 1, 0)


def test_split_chunk_flows_carry():
    model = FlowModel()
    decisions = run_case("split_chunk", model)
    tcp = [d for d in decisions if d.case is not None]
    assert tcp[0].case == FIRST
    assert all(d.case in (FIRST, IN_ORDER) for d in tcp)
    udp = [d for d in decisions if d.case is None]
    assert len(udp) == 2 and all(d.carry_in == b"" for d in udp)


def test_every_packet_own_flow_without_tracking():
    model = FlowModel(tracking=False)
    decisions = run_case("retransmit", model)
    assert len({d.flow_id for d in decisions}) == len(decisions)
    assert all(d.carry_in == b"" and d.case is None for d in decisions)


def test_sequence_wrap_is_in_order():
    model = FlowModel()
    frames = load_case(CASES / "retransmit.pcap")
    descriptors = [parse(frame.data) for frame in frames]
    assert descriptors[0].tcp_seq > 0xFFFFFF00
    assert descriptors[5].tcp_seq < 0x100
    run_case("retransmit", model)
    state = next(iter(model.flows.values()))
    assert state.expected_seq == (descriptors[6].tcp_seq + descriptors[6].payload_len) % (1 << 32)


def test_drop_flow_flag_sticks():
    model = FlowModel()
    frames = load_case(CASES / "resend.pcap")
    first = parse(frames[0].data)
    decision = model.lookup(first, first.payload(frames[0].data))
    assert not decision.drop_flow
    assert model.complete(decision, ACTION_DROP_FLOW) == PASSED
    second = parse(frames[1].data)
    later = model.lookup(second, second.payload(frames[1].data))
    assert later.drop_flow
    assert model.complete(later) == DROP_FLOW_FLAG


# Small streams built in place

def segment(seq, payload, flags=0x18, port=1000):
    return Descriptor(TCP, 60 + len(payload), 54, len(payload), src_ip=1, dst_ip=2,
                      src_port=port, dst_port=80, protocol=6, tcp_seq=seq, tcp_flags=flags)


def feed(model, seq, payload, flags=0x18, action=ACTION_PASS, port=1000, **lookup_args):
    decision = model.lookup(segment(seq, payload, flags, port), payload, **lookup_args)
    return decision, model.complete(decision, action)


def test_syn_takes_one_sequence_number_and_no_carry_bytes():
    model = FlowModel()
    decision, _ = feed(model, 100, b"", flags=0x02)
    assert decision.case == FIRST and decision.carry_out
    state = next(iter(model.flows.values()))
    assert state.expected_seq == 101 and state.carry_byte_count == 0
    decision, _ = feed(model, 101, b"\x01abc")
    assert decision.case == IN_ORDER and decision.carry_in == b""


def test_carry_byte_count_grows_one_byte_at_a_time():
    model = FlowModel()
    counts = []
    seq = 7
    for byte in b"xyzw":
        feed(model, seq, bytes([byte]))
        seq += 1
        counts.append(next(iter(model.flows.values())).carry_byte_count)
    assert counts == [1, 2, 3, 3]


def test_case_table_rows():
    model = FlowModel()
    feed(model, 1000, b"a" * 10)
    assert feed(model, 1010, b"b" * 10)[0].case == IN_ORDER
    assert feed(model, 1000, b"c" * 20)[0].case == RETRANSMISSION
    assert feed(model, 1015, b"d" * 10)[0].case == OVERLAP
    assert feed(model, 1100, b"e" * 10)[0].case == GAP
    state = next(iter(model.flows.values()))
    assert state.expected_seq == 1110


def test_wholly_old_segment_leaves_carry_and_sequence():
    model = FlowModel()
    feed(model, 50, b"0123456789")
    decision, _ = feed(model, 52, b"XY")
    assert decision.case == RETRANSMISSION and not decision.carry_out
    decision, _ = feed(model, 60, b"..")
    assert decision.carry_in == b"0123456789"


def test_dropped_range_catches_every_resend():
    model = FlowModel()
    feed(model, 0, b"....EVIL")
    decision, outcome = feed(model, 8, b"CODE....", action=ACTION_DROP)
    assert outcome == PASSED
    assert next(iter(model.flows.values())).dropped_range == (8, 16)
    assert feed(model, 8, b"CODE....")[1] == DROPPED_RANGE
    assert feed(model, 12, b"........")[1] == DROPPED_RANGE
    assert feed(model, 16, b"later")[1] == PASSED
    assert feed(model, 4, b"OLD.")[1] == PASSED
    assert model.dropped_range_drops == 2


def test_dropped_range_wraps_the_sequence_space():
    assert ranges_overlap(0xFFFFFFFE, 4, 1, 2)
    assert not ranges_overlap(0xFFFFFFFE, 2, 0, 2)
    assert not ranges_overlap(5, 0, 0, 10)


def dropped_range_of(model):
    return next(iter(model.flows.values())).dropped_range


def test_dropped_range_keeps_every_dropped_segment():
    # The split signature drops P1, P2 drops on its own, and both resends are dropped
    def at(offset):
        return (0xFFFFFFF0 + offset) % (1 << 32)

    model = FlowModel()
    feed(model, at(0), b"......DRO")
    feed(model, at(9), b"PPKT......", action=ACTION_DROP)
    assert dropped_range_of(model) == (at(9), at(19))
    feed(model, at(19), b"..........DROPPKT.....", action=ACTION_DROP)
    assert dropped_range_of(model) == (at(9), at(41))
    assert feed(model, at(9), b"PPKT......")[1] == DROPPED_RANGE
    resend = feed(model, at(19), b"..........DROPPKT.....", action=ACTION_DROP)
    assert resend[1] == DROPPED_RANGE
    assert feed(model, at(41), b"later")[1] == PASSED
    assert model.dropped_range_drops == 1


def test_dropped_range_grows_both_ways():
    assert grow_dropped_range(None, 100, 10) == (100, 110)
    assert grow_dropped_range((100, 110), 90, 5) == (90, 110)
    assert grow_dropped_range((100, 110), 120, 5) == (100, 125)
    assert grow_dropped_range((100, 110), 102, 3) == (100, 110)
    assert grow_dropped_range((0xFFFFFFF0, 0xFFFFFFF8), 4, 4) == (0xFFFFFFF0, 8)


def test_dropped_range_of_half_the_sequence_space_is_given_up():
    half = 1 << 31
    assert grow_dropped_range((0, 10), half - 20, 19) == (0, half - 1)
    assert grow_dropped_range((0, 10), half - 20, 20) == (half - 20, half)
    assert grow_dropped_range((100, 110), 100 + half, 4) == (100 + half, 104 + half)


def test_dropped_range_overlap_across_the_wrap():
    dropped = (0xFFFFFFFC, 4)
    assert overlaps_dropped_range(0xFFFFFFF0, 13, dropped)
    assert overlaps_dropped_range(3, 1, dropped)
    assert not overlaps_dropped_range(4, 10, dropped)
    assert not overlaps_dropped_range(0xFFFFFFF0, 12, dropped)
    assert not overlaps_dropped_range(0, 0, dropped)


def test_dropped_packets_leave_the_range_alone():
    model = FlowModel()
    feed(model, 100, b"x" * 10, action=ACTION_DROP)
    decision = model.lookup(segment(200, b"y" * 10), b"y" * 10)
    model.complete(decision, ACTION_DROP, dropped=True)
    decision = model.lookup(segment(300, b""), b"")
    model.complete(decision, ACTION_DROP)
    assert dropped_range_of(model) == (100, 110)


def test_unscanned_packet_leaves_the_flow_alone():
    model = FlowModel()
    feed(model, 10, b"abcd")
    decision, _ = feed(model, 14 + (1 << 30), b"junk", scanned=False)
    assert decision.case is None
    decision, _ = feed(model, 14, b"efgh")
    assert decision.case == IN_ORDER and decision.carry_in == b"abcd"


def test_new_image_generation_refuses_the_carry():
    model = FlowModel()
    feed(model, 10, b"SPLI", image_generation=1)
    decision, _ = feed(model, 14, b"TSIG", image_generation=2)
    assert decision.carry_refused and decision.carry_in == b""
    decision, _ = feed(model, 18, b"more", image_generation=2)
    assert decision.carry_in == b"TSIG"
    assert model.carry_refusals == 1


def test_reset_forgets_every_flow():
    model = FlowModel()
    feed(model, 10, b"SPLI")
    model.reset()
    decision, _ = feed(model, 14, b"TSIG")
    assert decision.case == FIRST and decision.carry_in == b""
    assert model.new_flows == 1


# End-to-end expectations built on the flow model

from mgd_ref import expect  # noqa: E402
from mgd_ref.compiler import read_signature_file  # noqa: E402


def corner_outcome(name, tracking):
    signatures, port_ranges = read_signature_file(CASES / "corner.sigs")
    return expect.expect_case(CASES / f"{name}.pcap", signatures, port_ranges, tracking=tracking)


def alerts(outcome):
    return [frame.index for frame in outcome.frames if frame.alert]


def test_split_signatures_need_flow_tracking():
    # Seven cuts at four alignments of SPLITSIG, and two cuts of Zq#
    assert len(alerts(corner_outcome("split_chunk", tracking=True))) == 30
    assert alerts(corner_outcome("split_chunk", tracking=False)) == []


def test_resend_completes_drop_flow_signature():
    outcome = corner_outcome("resend", tracking=True)
    dropped = [(frame.index, frame.reason) for frame in outcome.frames if not frame.egress]
    assert dropped == [(3, "verdict")]
    assert outcome.counters[expect.TCP_GAPS] == 1


def test_retransmission_with_other_bytes_is_not_joined():
    outcome = corner_outcome("retransmit", tracking=True)
    # Frame 1 completes RETRANSMIT from the carry, frame 4 holds it whole
    assert [f.index for f in outcome.frames if not f.egress] == [1, 4]


def test_alert_record_layout():
    outcome = corner_outcome("retransmit", tracking=False)
    record = next(frame.alert for frame in outcome.frames if frame.alert)
    assert len(record) == 128
    assert record[0:16] == (0xFFFF << 32 | 0x0A040001).to_bytes(16, "big")
    assert record[32:34] == (43000).to_bytes(2, "little")
    assert record[36] == 6 and record[38] == expect.ACTION_DROP
    assert record[64:66] == (9).to_bytes(2, "little")


def flow_outcome(name):
    cases = expect.all_cases()
    pcap_name, settings = cases[name]
    return expect.expect_named_case(CASES, name, pcap_name, settings, {})[0]


def reasons(outcome):
    return {frame.index: frame.reason for frame in outcome.frames if not frame.egress}


def test_drop_flow_reaches_the_packets_behind():
    outcome = flow_outcome("flow_drop_flow")
    dropped = reasons(outcome)
    assert [dropped[i] for i in (1, 2, 3)] == ["verdict", "drop_flow_flag", "drop_flow_flag"]
    assert [dropped[i] for i in (6, 7, 8)] == ["verdict", "drop_flow_flag", "drop_flow_flag"]
    assert 4 not in dropped and 9 not in dropped
    assert dropped[len(outcome.frames) - 1] == "drop_flow_flag"


def test_dropped_range_case():
    dropped = reasons(flow_outcome("flow_dropped_range"))
    assert dropped[1] == "verdict"
    assert sorted(i for i, reason in dropped.items() if reason == "dropped_range") == [2, 43, 44, 46]


def test_syn_and_short_first_segments_invent_no_bytes():
    dropped = reasons(flow_outcome("flow_syn_carry"))
    assert sorted(dropped) == [6, 8]


def test_mac_error_frame_leaves_the_flow_alone():
    outcome = flow_outcome("flow_mac_error")
    assert reasons(outcome) == {2: "mac_error", 5: "verdict"}
    assert [frame.index for frame in outcome.frames if frame.alert] == [3, 5]


def test_epoch_switch_starts_the_next_packet_at_the_root():
    outcome = flow_outcome("flow_epoch_switch")
    assert [frame.index for frame in outcome.frames if frame.alert] == [4]
    # The other flow goes idle across the switch and is refused as well
    assert outcome.counters[expect.CARRY_MISMATCH] == 2
    record = next(frame.alert for frame in outcome.frames if frame.alert)
    assert record[58:60] == (2).to_bytes(2, "little")


def test_flow_resumed_after_reset_is_new():
    outcome = flow_outcome("flow_reset_resume")
    assert [frame.index for frame in outcome.frames if frame.alert] == [2]
    assert outcome.counters[expect.FLOW_TCP_INIT] == 1


def test_full_ring_takes_all_but_one_record_pair():
    outcome = flow_outcome("ring_full")
    assert outcome.counters[expect.ALERTS_WRITTEN] == 3
    assert outcome.counters[expect.ALERTS_DROPPED] == 51 - 3


def test_policies_without_scanning():
    opened = flow_outcome("no_image_open")
    closed = flow_outcome("overload_closed")
    assert all(frame.egress and frame.tuser >> 2 == 2 for frame in opened.frames)
    assert opened.counters[expect.NO_TABLE_FORWARDS] == 90
    assert not any(frame.egress for frame in closed.frames)
    assert closed.counters[expect.OVERLOAD_DROPS] == 90


def test_flag_and_range_count_only_the_drops_they_cause():
    model = FlowModel()
    feed(model, 100, b"x" * 10)
    feed(model, 110, b"y" * 10, action=ACTION_DROP)
    _, outcome = feed(model, 110, b"z" * 10, action=ACTION_DROP)
    assert outcome == DROPPED_RANGE and model.dropped_range_drops == 0
    _, outcome = feed(model, 110, b"z" * 10)
    assert outcome == DROPPED_RANGE and model.dropped_range_drops == 1
    feed(model, 120, b"w" * 10, action=ACTION_DROP_FLOW)
    _, outcome = feed(model, 130, b"v" * 10, action=ACTION_DROP)
    assert outcome == DROP_FLOW_FLAG and model.drop_flow_drops == 0
    _, outcome = feed(model, 140, b"u" * 10)
    assert outcome == DROP_FLOW_FLAG and model.drop_flow_drops == 1


def test_new_flows_past_the_pool_displace():
    model = FlowModel(records=3)
    for port in range(5):
        model.lookup(segment(100, b"x", port=port), b"x")
    model.lookup(segment(101, b"y", port=0), b"y")
    assert (model.new_flows, model.collisions) == (5, 2)
    model.reset()
    assert (model.records, model.collisions) == (3, 0)


def test_nearly_full_case_counts_its_displacements():
    counters = {}
    for line in (CASES / "flow_new_4096_full.expect").read_text().splitlines():
        words = line.split()
        if words[0] == "counter":
            counters[int(words[1])] = int(words[2])
    assert counters[expect.FLOW_NEW] == 8090 + 2 + 4096
    assert counters[expect.FLOW_COLLISIONS] == 8090 + 2 + 4096 - expect.FLOW_RECORDS


def test_committed_expectations_are_current(tmp_path):
    sets = {}
    for name, (pcap_name, settings) in expect.all_cases().items():
        outcome, pcap = expect.expect_named_case(CASES, name, pcap_name, settings, sets)
        fresh = tmp_path / f"{name}.expect"
        expect.write_expectations(outcome, fresh, pcap.name, f"{settings.sigs}.sigs",
                                  settings.tracking, expect.case_digest(pcap), settings)
        committed = CASES / f"{name}.expect"
        assert committed.exists(), f"{committed.name} missing, run {expect.SCRIPT}"
        assert fresh.read_text() == committed.read_text(), f"{committed.name} is stale"


# Records, the pool and the table sweep

def test_pool_runs_dry_without_the_sweep():
    model = FlowModel(records=4)
    for port in range(6):
        model.lookup(segment(0, b"x", port=port), b"x")
    assert (model.new_flows, model.collisions, model.records_in_use) == (6, 2, 4)


def test_swept_records_go_back_to_the_pool():
    model = FlowModel(records=4)
    for port in range(4):
        model.lookup(segment(0, b"x", port=port), b"x")
    assert model.sweep() == 4
    for port in range(10, 14):
        model.lookup(segment(0, b"x", port=port), b"x")
    assert (model.new_flows, model.collisions, model.sweep_freed) == (8, 0, 4)
    assert model.records_in_use == 4


def test_swept_flow_comes_back_as_new():
    model = FlowModel(records=8)
    first, _ = feed(model, 1000, b"....SPLI")
    feed(model, 0, b"drop", port=7, action=ACTION_DROP_FLOW)
    assert model.sweep() == 2
    decision, _ = feed(model, 1008, b"TSIG....")
    assert decision.case == FIRST and decision.carry_in == b""
    assert decision.flow_id != first.flow_id

    # Sequence restarted: an old sequence number is a first packet, not a retransmission
    decision, _ = feed(model, 500, b"abcd")
    assert decision.case == RETRANSMISSION
    model.sweep()
    decision, _ = feed(model, 500, b"abcd")
    assert decision.case == FIRST and decision.carry_out

    # Drop-flow does not survive the sweep
    decision, outcome = feed(model, 4, b"next", port=7)
    assert not decision.drop_flow and outcome == PASSED
    assert (model.timeouts, model.sweep_freed) == (0, 3)


def test_sweep_of_named_flows():
    model = FlowModel(records=4)
    keys = []
    for port in range(3):
        descriptor = segment(0, b"x", port=port)
        model.lookup(descriptor, b"x")
        keys.append(descriptor.flow_key())
    assert model.sweep(keys[:2]) == 2
    assert model.records_in_use == 1
    decision, _ = feed(model, 1, b"y", port=2)
    assert decision.case == IN_ORDER


def test_named_sweep_refused_after_a_displacement():
    model = FlowModel(records=1)
    model.lookup(segment(0, b"x", port=1), b"x")
    model.lookup(segment(0, b"x", port=2), b"x")
    assert model.collisions == 1
    try:
        model.sweep([segment(0, b"x", port=1).flow_key()])
    except ValueError:
        pass
    else:
        raise AssertionError("a named sweep after a displacement must be refused")
    assert model.sweep() == 1


def test_timeout_in_place_is_not_a_sweep():
    model = FlowModel(records=4)
    feed(model, 0, b"....SPLI")
    model.expire()
    decision, _ = feed(model, 8, b"TSIG")
    assert decision.case == FIRST and decision.carry_in == b""
    assert (model.timeouts, model.new_flows, model.sweep_freed, model.records_in_use) == (1, 1, 0, 1)


def test_sweep_count_bounded_by_the_free_list():
    model = FlowModel(records=8, free_list=2)
    for port in range(6):
        model.lookup(segment(0, b"x", port=port), b"x")
    model.sweep()
    assert model.sweep_freed_range() == (2, 6)

    # Eight more new flows: with none displaced the sweep must have given back six
    for port in range(10, 18):
        model.lookup(segment(0, b"x", port=port), b"x")
    assert model.collisions == 0
    assert model.sweep_freed_range() == (6, 6)


def test_sweep_count_exact_when_the_list_holds_every_flow():
    model = FlowModel(records=8, free_list=4)
    for port in range(3):
        model.lookup(segment(0, b"x", port=port), b"x")
    model.sweep()
    assert model.sweep_freed_range() == (3, 3)


def test_stale_record_restarts_in_place():
    model = FlowModel(records=4)
    first, _ = feed(model, 0, b"....SPLI")
    model.mark_stale(segment(0, b"x").flow_key())
    decision, _ = feed(model, 8, b"TSIG")
    assert decision.case == FIRST and decision.carry_in == b""
    assert decision.flow_id == first.flow_id
    assert (model.stale_restarts, model.new_flows, model.timeouts) == (1, 1, 0)

    # Only the next lookup restarts
    decision, _ = feed(model, 12, b"more")
    assert decision.case == IN_ORDER and model.stale_restarts == 1


def test_stale_mark_of_an_unknown_flow_is_ignored():
    model = FlowModel(records=4)
    model.mark_stale(segment(0, b"x", port=9).flow_key())
    decision, _ = feed(model, 0, b"x", port=9)
    assert decision.case == FIRST
    assert (model.stale_restarts, model.new_flows) == (0, 1)


def test_write_error_case_expects_one_restart():
    outcome, _ = expect.expect_named_case(
        CASES, "flow_evict_write_error", "flow_evict_remiss",
        expect.NEW_CASES["flow_evict_write_error"], {})
    assert outcome.counters[expect.FLOW_STALE_RESTART] == 1
    assert outcome.counters[expect.FLOW_NEW] == 5001
    # The second half finds no carry, so SPLITSIG is not found
    assert outcome.counters.get(expect.ALERTS_WRITTEN, 0) == 0


def test_returning_flows_may_restart_in_place():
    outcome, _ = expect.expect_named_case(
        CASES, "flow_pool_recycle", "flow_pool_recycle",
        expect.NEW_CASES["flow_pool_recycle"], {})
    assert outcome.returning == 24
    total = outcome.counters[expect.FLOW_NEW] + outcome.counters[expect.FLOW_TIMEOUTS]
    assert outcome.sums == [((expect.FLOW_NEW, expect.FLOW_TIMEOUTS), total)]
    assert outcome.ranges[expect.FLOW_TIMEOUTS] == (0, 24)
    low, high = outcome.ranges[expect.FLOW_SWEEP_FREED]
    assert low == max(expect.FLOW_FREE_LIST, total - expect.FLOW_RECORDS) - 24


def test_verdict_lines_for_policy_accounting(tmp_path):
    settings = expect.NEW_CASES["flow_alert_rate"]
    outcome, pcap = expect.expect_named_case(CASES, "flow_alert_rate", "flow_alert_rate",
                                             settings, {})
    path = tmp_path / "case.expect"
    expect.write_expectations(outcome, path, pcap.name, "flow.sigs", True,
                              expect.case_digest(pcap), settings)
    verdicts = [line.split() for line in path.read_text().splitlines()
                if line.startswith("verdict ")]
    assert len(verdicts) == 4096
    assert all(line[2] == str(expect.ACTION_ALERT) for line in verdicts)
