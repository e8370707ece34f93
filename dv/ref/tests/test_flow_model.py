"""Flow model TCP cases on the retransmission and resend pcaps and on small streams."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mgd_ref.flow_model import (FIRST, GAP, IN_ORDER, OVERLAP, RETRANSMISSION,  # noqa: E402
                                FlowModel)
from mgd_ref.parser_model import parse  # noqa: E402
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
    assert model.counts == {GAP: 0, RETRANSMISSION: 2, OVERLAP: 1}


def test_resend_after_loss():
    model = FlowModel()
    decisions = run_case("resend", model)
    assert [d.case for d in decisions] == [FIRST, GAP, RETRANSMISSION, IN_ORDER]
    assert decisions[3].carry_in.endswith(b"GAP")
    assert model.counts == {GAP: 1, RETRANSMISSION: 1, OVERLAP: 0}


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
    model.complete(decision.flow_id, drop_flow=True)
    second = parse(frames[1].data)
    assert model.lookup(second, second.payload(frames[1].data)).drop_flow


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


def test_committed_expectations_are_current(tmp_path):
    for sigs in CASES.glob("*.sigs"):
        (tmp_path / sigs.name).write_bytes(sigs.read_bytes())
    signature_sets = {}
    for pcap in sorted(CASES.glob("*.pcap")):
        name = expect.CASE_SIGNATURES.get(pcap.stem, "corner")
        if name not in signature_sets:
            signature_sets[name] = read_signature_file(CASES / f"{name}.sigs")
        outcome = expect.expect_case(pcap, *signature_sets[name])
        fresh = tmp_path / f"{pcap.stem}.expect"
        expect.write_expectations(outcome, fresh, pcap.name, f"{name}.sigs", False,
                                  expect.case_digest(pcap))
        committed = CASES / f"{pcap.stem}.expect"
        assert committed.exists(), f"{committed.name} missing, run {expect.SCRIPT}"
        assert fresh.read_text() == committed.read_text(), f"{committed.name} is stale"
