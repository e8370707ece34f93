"""Brute-force matcher and carry rules, and the table-driven scan across packets."""

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mgd_ref import compiler, config, image, matcher  # noqa: E402
from mgd_ref.compiler import Signature  # noqa: E402
from mgd_ref.matcher import Carry  # noqa: E402

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "signatures"


def build(signatures, geometry=config.PNR):
    tables = compiler.compile_tables(signatures, (), geometry, 1)
    scanner = image.TableScanner(image.read_image(image.write_image(tables), geometry))
    return tables, scanner


def table_packet(tables, scanner, result, seq, carry_in):
    """The same packet through the table-driven scan, lanes loaded from the carry."""
    start = (seq - result.carried) & 0xFFFFFFFF
    lanes = [carry_in.lanes[(start + a) % 4] if result.accepted else (None, None) for a in range(4)]
    events, lanes_out = scanner.scan(result.stream, result.carried, lanes)
    return events, lanes_out, start


def test_overlapping_occurrences():
    events = matcher.find_events([Signature(0, b"aa"), Signature(1, b"aba")], b"aaaaba")
    assert [(e.sig, e.end_offset) for e in events] == [(0, 2), (0, 3), (0, 4), (1, 6)]


def test_carried_bytes_are_not_reported_again():
    signatures = [Signature(0, b"xy"), Signature(1, b"yz"), Signature(2, b"x")]
    events = matcher.find_events(signatures, b"xyz" + b"zxy", carried=3)
    assert [(e.sig, e.end_offset) for e in events] == [(2, 2), (0, 3)]
    events = matcher.find_events(signatures, b"xy" + b"z", carried=2)
    assert [(e.sig, e.end_offset) for e in events] == [(1, 1)]


def test_scan_order():
    signatures = [Signature(5, b"abcd"), Signature(3, b"abcde"), Signature(4, b"bcde"),
                  Signature(1, b"e"), Signature(2, b"de"), Signature(0, b"abcdabcd")]
    events = matcher.find_events(signatures, b"abcdabcde")
    order = [(e.step, e.kind, e.sig) for e in events]
    assert order == sorted(order)
    assert [e.sig for e in events] == [5, 0, 5, 4, 2, 1, 3]
    assert [e.step for e in events] == [0, 4, 4, 5, 7, 8, 8]
    assert [e.kind for e in events] == [6, 6, 6, 6, 1, 0, 3]


def test_split_signature_every_cut_and_alignment():
    signatures = [Signature(0, b"SPLITSIG"), Signature(1, b"Zq#"), Signature(2, b"SPLITSIGNATURE!")]
    tables, scanner = build(signatures)
    for text in (b"SPLITSIG", b"Zq#", b"SPLITSIGNATURE!"):
        for cut in range(1, len(text)):
            for lead in range(4):
                for base in (1000, 0xFFFFFFFE):
                    first = b"." * (20 + lead) + text[:cut]
                    second = text[cut:] + b"-" * 9
                    one = matcher.scan_packet(tables, first, base, None, 1)
                    two = matcher.scan_packet(tables, second, (base + len(first)) & 0xFFFFFFFF,
                                              one.carry_out, 1)
                    assert two.accepted and not two.mismatch
                    whole = matcher.find_events(signatures, first + second)
                    assert len(one.events) + len(two.events) == len(whole)
                    assert [e.sig for e in one.events + two.events] == [e.sig for e in whole]
                    for result, seq, carry in ((one, base, None), (two, base + len(first), one.carry_out)):
                        events, lanes, start = table_packet(tables, scanner, result,
                                                            seq & 0xFFFFFFFF, carry)
                        assert [e[:4] for e in events] == [
                            (e.step, e.kind, e.sig, e.end_offset) for e in result.events]
                        for lane in range(4):
                            assert result.carry_out.lanes[(start + lane) % 4] == lanes[lane]


def test_long_flow_in_random_segments():
    signatures, _ = compiler.read_signature_file(CASES / "slice_a.sigs")
    tables, scanner = build(signatures)
    rng = random.Random(4)
    for trial in range(6):
        style = matcher.PAYLOAD_STYLES[trial % 4]
        stream = matcher.make_payload(rng, tables.signatures, 3000, style)
        seq, carry, got = rng.randrange(1 << 32), None, []
        position = 0
        while position < len(stream):
            size = rng.choice((0, 1, 2, 3, 5, 17, 64, 300))
            payload = stream[position:position + size]
            result = matcher.scan_packet(tables, payload, seq, carry, 7)
            events, lanes, start = table_packet(tables, scanner, result, seq, carry)
            assert [e[:4] for e in events] == [(e.step, e.kind, e.sig, e.end_offset) for e in result.events]
            for lane in range(4):
                assert result.carry_out.lanes[(start + lane) % 4] == lanes[lane]
            got += [(e.sig, position + e.end_offset) for e in result.events]
            seq = (seq + len(payload)) & 0xFFFFFFFF
            carry = result.carry_out
            position += size
        whole = [(e.sig, e.end_offset) for e in matcher.find_events(tables.signatures, stream)]
        assert sorted(got) == sorted(whole)


def test_carry_bytes_and_tags():
    tables, _ = build([Signature(0, b"abcdef")])
    one = matcher.scan_packet(tables, b"ab", 100, None, 3)
    assert one.carry_out.data == b"ab" and one.carry_out.next_seq == 102
    assert one.carry_out.image_gen == 3
    two = matcher.scan_packet(tables, b"cd", 102, one.carry_out, 3)
    assert two.carried == 2 and two.carry_out.data == b"bcd"
    three = matcher.scan_packet(tables, b"ef", 104, two.carry_out, 3)
    assert three.carried == 3 and [(e.sig, e.end_offset) for e in three.events] == [(0, 2)]
    assert three.carry_out.data == b"def"


def test_carry_mismatch():
    tables, _ = build([Signature(0, b"abcdef")])
    one = matcher.scan_packet(tables, b"xxabc", 10, None, 3)
    for seq, generation in ((16, 3), (15, 4)):
        result = matcher.scan_packet(tables, b"def", seq, one.carry_out, generation)
        assert result.mismatch and not result.accepted and result.carried == 0
        assert result.events == []
    good = matcher.scan_packet(tables, b"def", 15, one.carry_out, 3)
    assert good.accepted and [(e.sig, e.end_offset) for e in good.events] == [(0, 3)]
    absent = matcher.scan_packet(tables, b"def", 15, Carry(valid=0), 3)
    assert not absent.mismatch and not absent.accepted


def test_lane_that_completes_no_chunk_keeps_its_state():
    tables, _ = build([Signature(0, b"abcdefgh"), Signature(1, b"abcd")])
    one = matcher.scan_packet(tables, b"..abcd", 0, None, 1)
    state = tables.states[(b"abcd",)]
    assert one.carry_out.lanes[2] == (state, tables.chunk_ids[b"abcd"])
    two = matcher.scan_packet(tables, b"e", 6, one.carry_out, 1)
    assert two.carry_out.lanes[2] == one.carry_out.lanes[2]
    three = matcher.scan_packet(tables, b"fgh", 7, two.carry_out, 1)
    assert [(e.sig, e.end_offset) for e in three.events] == [(0, 3)]


def check_flow(tables, scanner, payloads, seq=5000, generation=1):
    """Scan payloads as one in-order flow through the model and the tables, and
    check that together they report exactly the occurrences of the whole stream."""
    carry, got, position = None, [], 0
    for payload in payloads:
        result = matcher.scan_packet(tables, payload, seq, carry, generation)
        events, lanes, start = table_packet(tables, scanner, result, seq, carry)
        assert [e[:4] for e in events] == [(e.step, e.kind, e.sig, e.end_offset) for e in result.events]
        for lane in range(4):
            assert result.carry_out.lanes[(start + lane) % 4] == lanes[lane]
        got += [(e.sig, position + e.end_offset) for e in result.events]
        seq = (seq + len(payload)) & 0xFFFFFFFF
        carry = result.carry_out
        position += len(payload)
    whole = [(e.sig, e.end_offset) for e in matcher.find_events(tables.signatures, b"".join(payloads))]
    assert sorted(got) == sorted(whole)
    return got, carry


def test_dr26_syn_then_last_byte_of_signature():
    tables, scanner = build([Signature(0, b"\x00\x00\x00\x01"), Signature(1, b"\x00\x01"),
                             Signature(2, b"\x01")])
    syn = matcher.scan_packet(tables, b"", 100, None, 1)
    assert syn.carry_out.byte_count == 0 and syn.carry_out.lanes == [(None, None)] * 4
    got, _ = check_flow(tables, scanner, [b"", b"\x01\x02\x03"], seq=100)
    assert got == [(2, 1)]


def test_dr26_short_first_segments():
    tables, scanner = build([Signature(0, b"\x00\x00\x00\x01"), Signature(1, b"abcdef"),
                             Signature(2, b"xab")])
    for sizes in ((1, 5), (2, 4), (3, 3), (1, 1, 4), (1, 1, 1, 3), (0, 1, 0, 5)):
        stream = b"abcdef"
        payloads, position = [], 0
        for size in sizes:
            payloads.append(stream[position:position + size])
            position += size
        got, carry = check_flow(tables, scanner, payloads)
        assert got == [(1, 6)]
        assert carry.byte_count == 3 and carry.data == b"def"
    counts = []
    carry, seq = None, 7
    for payload in (b"", b"a", b"b", b"c", b"d"):
        result = matcher.scan_packet(tables, payload, seq, carry, 1)
        carry, seq = result.carry_out, seq + len(payload)
        counts.append(carry.byte_count)
    assert counts == [0, 1, 2, 3, 3]


def test_dr22_whole_chunk_on_last_byte_reported_once():
    signatures = [Signature(0, b"ENDS"), Signature(1, b"THEN"), Signature(2, b"ENDSTHEN"),
                  Signature(3, b"ENDSTHENMORE")]
    tables, scanner = build(signatures)
    for lead in range(4):
        first = b"." * lead + b"ENDS"
        got, _ = check_flow(tables, scanner, [first, b"THENMORE", b"x"])
        assert got.count((0, lead + 4)) == 1 and (3, lead + 12) in got
        one = matcher.scan_packet(tables, first, 0, None, 1)
        assert [(e.sig, e.end_offset) for e in one.events] == [(0, lead + 4)]


def test_split_inside_a_chunk_every_alignment():
    signatures, _ = compiler.read_signature_file(CASES / "nested.sigs")
    tables, scanner = build(signatures)
    text = b"abcdefghijklmnopqrstuvwx"
    for lead in range(4):
        for cut in range(1, len(text)):
            check_flow(tables, scanner, [b"-" * lead + text[:cut], text[cut:] + b"+"], seq=lead * 7)


def test_periodic_flow_in_small_segments():
    signatures, _ = compiler.read_signature_file(CASES / "periodic.sigs")
    tables, scanner = build(signatures)
    rng = random.Random(9)
    for unit in (b"\x90", b"AB", b"abc"):
        stream = unit * 200
        payloads, position = [], 0
        while position < len(stream):
            size = rng.choice((0, 1, 2, 3, 4, 5, 7, 13))
            payloads.append(stream[position:position + size])
            position += size
        check_flow(tables, scanner, payloads)


def test_set_8192_flow_full_size():
    signatures, _ = compiler.read_signature_file(CASES / "set_8192.sigs")
    tables, scanner = build(signatures, config.FULL)
    rng = random.Random(8192)
    for style in ("signatures", "text"):
        stream = matcher.make_payload(rng, signatures, 2500, style)
        payloads, position = [], 0
        while position < len(stream):
            size = rng.choice((0, 1, 2, 3, 6, 41, 300, 700))
            payloads.append(stream[position:position + size])
            position += size
        got, _ = check_flow(tables, scanner, payloads)
        assert got
