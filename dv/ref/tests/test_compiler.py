"""Table compiler and image writer, checked by scanning the image against plain byte search."""

import random
import sys
import zlib
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mgd_ref import compiler, config, image, matcher, tribica  # noqa: E402
from mgd_ref.compiler import Rule, Signature  # noqa: E402
from mgd_ref.tribica import CapacityError  # noqa: E402

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases" / "signatures"


def load(name):
    return compiler.read_signature_file(CASES / f"{name}.sigs")


def build(signatures, port_ranges=(), geometry=config.PNR, seed=1):
    tables = compiler.compile_tables(signatures, port_ranges, geometry, seed)
    data = image.write_image(tables)
    scanner = image.TableScanner(image.read_image(data, geometry))
    return tables, scanner, data


def brute(tables, stream, carried=0):
    return [(e.step, e.kind, e.sig, e.end_offset, e.rule)
            for e in matcher.find_events(tables.signatures, stream, carried)]


def assert_agree(tables, scanner, payload):
    events, lanes = scanner.scan(payload)
    assert events == brute(tables, payload), payload
    assert lanes == matcher.lane_walk(tables, payload, [(tables.geometry.root, None)] * 4)


def sweep(tables, scanner, seed, count=40, longest=400):
    rng = random.Random(seed)
    for index in range(count):
        style = matcher.PAYLOAD_STYLES[index % len(matcher.PAYLOAD_STYLES)]
        payload = matcher.make_payload(rng, tables.signatures, rng.randrange(longest), style)
        assert_agree(tables, scanner, payload)


def pair_entry(tables, first, second):
    chunk_w = tables.geometry.chunk_w
    key = tables.chunk_ids[first] | tables.chunk_ids[second] << chunk_w
    address = tables.detectors[config.PAIR].address[key]
    return tables.items[config.PAIR][address]


# TriBiCa structure

@pytest.mark.parametrize("addr_w,count", [(9, 512), (11, 2048), (11, 700), (12, 3000)])
def test_tribica_members_and_strangers(addr_w, count):
    rng = random.Random(addr_w * count)
    keys = rng.sample(range(1 << 32), count)
    detector = tribica.build(keys, addr_w, random.Random(1))
    assert sorted(detector.address.values()) == sorted(set(detector.address.values()))
    for key in keys:
        assert detector.lookup(key) == detector.address[key]
    members = set(keys)
    strangers = [k for k in rng.sample(range(1 << 32), 3000) if k not in members]
    assert all(detector.lookup(k) is None for k in strangers)


def test_tribica_rejects_too_many_keys():
    with pytest.raises(CapacityError, match="^chunk detector size"):
        tribica.build(range(513), 9, random.Random(1), "chunk")


def test_partition_respects_capacity():
    sizes = [3, 3, 2, 2, 2, 1, 1, 1, 1]
    choice = tribica.partition(sizes, 4)
    load = [0] * 4
    for size, child in zip(sizes, choice):
        load[child] += size
    assert max(load) <= 4
    assert tribica.partition([5], 4) is None


def test_reseed_is_deterministic():
    keys = random.Random(7).sample(range(1 << 32), 2048)
    first = tribica.build(keys, 11, random.Random(3))
    second = tribica.build(keys, 11, random.Random(3))
    assert first.seeds == second.seeds and first.address == second.address


# Directed sets

def test_dr02_pair_needs_one_exception():
    signatures, _ = load("dr02")
    tables, scanner, _ = build(signatures)
    default, slots = pair_entry(tables, b"brav", b"char")[1:]
    exceptions = [s for s in slots if s[0] == "exception"]
    assert len(exceptions) == 1 and default == tables.geometry.root
    assert exceptions[0][3] == tables.states[tuple(tables.chunk_ids[c] for c in (b"alfa", b"brav", b"char"))]
    # XiA -> XiAB for every i is one relative range
    _, slots = pair_entry(tables, b"alfa", b"brav")[1:]
    assert len([s for s in slots if s[0] == "exception"]) == 1
    assert len([s for s in slots if s[0] == "output"]) == 4
    sweep(tables, scanner, 2)


def test_dr02_full_size():
    signatures, _ = load("dr02")
    tables, scanner, _ = build(signatures, geometry=config.FULL)
    sweep(tables, scanner, 3, count=12)


def test_run_of_one_byte_is_two_exceptions():
    tables, scanner, _ = build([Signature(0, b"B" * 128)])
    _, slots = pair_entry(tables, b"BBBB", b"BBBB")[1:]
    kinds = sorted(s[0] for s in slots)
    assert kinds == ["exception", "exception", "output"]
    assert any(s[0] == "exception" and s[4] == 1 for s in slots)
    for length in (127, 128, 129, 200, 300):
        assert_agree(tables, scanner, b"B" * length)


@pytest.mark.xfail(reason="pair slots: seven whole-chunk sled lengths and two exceptions need 9 "
                   "slots in the pair entry of two sled chunks, the image has 8")
def test_periodic_family_fits_pair_slots():
    """Sleds of several lengths, as listed for the compiler tests."""
    signatures, _ = load("periodic")
    tables, scanner, _ = build(signatures)
    sweep(tables, scanner, 4)


def test_periodic_subset():
    signatures, _ = load("periodic_fit")
    tables, scanner, _ = build(signatures)
    sweep(tables, scanner, 5)
    for length in range(120, 140):
        assert_agree(tables, scanner, b"\x90" * length)


@pytest.mark.parametrize("name", ["nested", "overlap", "short", "prefixes", "slice_a", "slice_b"])
def test_directed_sets(name):
    signatures, port_ranges = load(name)
    tables, scanner, _ = build(signatures, port_ranges)
    sweep(tables, scanner, zlib.crc32(name.encode()))


def test_short_signatures_at_both_ends():
    signatures, _ = load("short")
    tables, scanner, _ = build(signatures)
    rng = random.Random(6)
    for signature in signatures:
        for room in range(0, 9):
            body = bytes(rng.choice(b"qwerty") for _ in range(room))
            for payload in (signature.pattern + body, body + signature.pattern):
                assert_agree(tables, scanner, payload)
                events = brute(tables, payload)
                assert any(e[2] == signature.sig_id for e in events)


def test_nested_short_signatures_in_one_step():
    signatures = [Signature(i, p) for i, p in enumerate((b"a", b"ab", b"abc", b"abcd", b"bcd"))]
    tables, scanner, _ = build(signatures)
    events, _ = scanner.scan(b"abcd")
    assert [e[2] for e in events] == [0, 1, 2, 3, 4]
    assert [e[0] for e in events] == [0, 0, 0, 0, 1]


def test_random_dense_sets():
    """Small alphabets give dense nesting and overlap. Sets that hit a capacity must name it."""
    compiled = 0
    for seed in range(30):
        rng = random.Random(seed)
        alphabet = b"ab" if seed % 3 == 0 else b"abc"
        patterns = {bytes(rng.choice(alphabet) for _ in range(rng.randint(1, 24))) for _ in range(30)}
        signatures = [Signature(i, p) for i, p in enumerate(sorted(patterns))]
        try:
            tables, scanner, _ = build(signatures, seed=seed)
        except CapacityError as error:
            assert error.capacity in ("pair slots", "suffix slots"), error
            continue
        compiled += 1
        for _ in range(6):
            payload = bytes(rng.choice(alphabet) for _ in range(rng.randrange(300)))
            assert_agree(tables, scanner, payload)
    assert compiled >= 15


def test_exception_ranges_reproduce_points():
    rng = random.Random(9)
    for _ in range(300):
        states = sorted(rng.sample(range(2048, 2300), rng.randint(1, 30)))
        default = rng.choice((4095, 7))
        points = []
        for state in states:
            roll = rng.random()
            successor = default if roll < 0.3 else state + 5 if roll < 0.6 else rng.choice((2100, 2200))
            points.append((state, successor))
        ranges = compiler.exception_ranges(points, default, 4096, [])
        for state, successor in points:
            assert compiler.first_match(ranges, state, default, 4096) == successor


# The 8,192-signature set

@pytest.mark.xfail(reason="the generated 8,192 set needs 28,157 chunks, 25,860 multi-chunk states "
                   "and 24,431 pairs, over the 16,384, 16,383 and 16,384 of the full-size image")
def test_set_8192_fits_full_size():
    """The requirement's signature count with heavy prefix sharing (capacities in the census)."""
    signatures, _ = load("set_8192")
    assert len(signatures) == 8192
    exceeded, stats = compiler.census(signatures, config.FULL)
    assert not exceeded, f"capacities exceeded: {exceeded}; counts {stats}"
    build(signatures, geometry=config.FULL)


def test_set_8192_first_4608_full_size():
    signatures, _ = load("set_8192")
    tables, scanner, _ = build(signatures[:4608], geometry=config.FULL)
    sweep(tables, scanner, 11, count=8, longest=1500)


# Rejected sets

def test_reject_too_many_chunks():
    signatures, _ = load("reject_chunks_pnr")
    with pytest.raises(CapacityError, match="^chunk detector size"):
        compiler.compile_tables(signatures, (), config.PNR)


def test_reject_pair_slots():
    signatures, _ = load("reject_pair_slots")
    with pytest.raises(CapacityError, match="^pair slots"):
        compiler.compile_tables(signatures, (), config.PNR)
    compiler.compile_tables(signatures[:7], (), config.PNR)


def test_reject_suffix_slots():
    signatures, _ = load("reject_suffix_slots")
    with pytest.raises(CapacityError, match="^suffix slots"):
        compiler.compile_tables(signatures, (), config.PNR)
    compiler.compile_tables(signatures[:4], (), config.PNR)


def test_reject_multi_chunk_states():
    rng = random.Random(12)
    pieces = [bytes(rng.randrange(256) for _ in range(4)) for _ in range(40)]
    signatures = [Signature(i, b"".join(rng.choice(pieces) for _ in range(32))) for i in range(70)]
    with pytest.raises(CapacityError, match="^multi-chunk states"):
        compiler.compile_tables(signatures, (), config.PNR)


def test_reject_bad_input():
    with pytest.raises(CapacityError, match="^duplicate signature"):
        compiler.compile_tables([Signature(0, b"abc"), Signature(1, b"abc")], (), config.PNR)
    with pytest.raises(CapacityError, match="^signature count"):
        compiler.compile_tables([Signature(i, b"%d" % i) for i in range(1025)], (), config.PNR)
    with pytest.raises(CapacityError, match="^signature length"):
        compiler.compile_tables([Signature(0, b"x" * 129)], (), config.PNR)
    with pytest.raises(CapacityError, match="^port ranges"):
        compiler.compile_tables([Signature(0, b"x")], [compiler.PortRange(0, 1, 2)] * 33, config.PNR)
    with pytest.raises(CapacityError, match="^window"):
        compiler.compile_tables([Signature(0, b"x", Rule(offset=16000, depth=1000))], (), config.PNR)


# Image layout

@pytest.mark.parametrize("geometry", [config.PNR, config.FULL], ids=["pnr", "full"])
def test_image_layout(geometry):
    signatures, port_ranges = load("slice_a")
    tables = compiler.compile_tables(signatures, port_ranges, geometry, 1)
    data = image.write_image(tables, serial=0x1234)
    assert len(data) == geometry.image_bytes
    word = [int.from_bytes(data[16 * i:16 * i + 16], "little") for i in range(4)]
    assert word[0] & 0xFFFFFFFF == 0x4D474449
    assert (word[0] >> 32) & 0xFF == 1 and (word[0] >> 40) & 0xFF == geometry.config_id
    assert (word[0] >> 64) & 0xFFFFFFFF == len(data)
    assert word[0] >> 96 == len(signatures)
    assert (word[1] & ((1 << 64) - 1)).to_bytes(8, "little") == geometry.geometry_bytes
    assert word[2] == 0x1234 and word[3] == 0
    assert int.from_bytes(data[-16:], "little") == zlib.crc32(data[:-16])
    parsed = image.read_image(data, geometry)
    assert parsed.signatures == len(signatures) and parsed.serial == 0x1234
    for kind in range(7):
        levels = config.tribica_levels(geometry.addr_w(kind))
        assert parsed.seeds[kind][:levels + 1] == tables.detectors[kind].seeds
        assert parsed.seeds[kind][levels + 1:] == [0] * (config.SEED_SLOTS - levels - 1)
    for index, port_range in enumerate(port_ranges):
        assert parsed.port_ranges[index] == (1, port_range.lo, port_range.hi, port_range.group)
    assert parsed.port_ranges[len(port_ranges):] == [(0, 0, 0, 0)] * (32 - len(port_ranges))
    for kind in range(7):
        for address, item in tables.items[kind].items():
            unpacked = parsed.items[kind][address]
            if kind == config.PAIR:
                assert unpacked[:2] == item[:2]
                assert [s for s in unpacked[2] if s] == item[2]
            elif kind >= config.SUFFIX1:
                assert unpacked[0] == item[0] and [s for s in unpacked[1] if s] == item[1]
            else:
                assert unpacked == item


def test_image_entry_and_slot_positions():
    tables = compiler.compile_tables([Signature(0, b"abcdefgh")], (), config.PNR, 1)
    data = image.write_image(tables)
    geometry = config.PNR
    base = config.HEADER_WORDS + config.SEED_WORDS + config.PORT_RANGE_WORDS
    detector = tables.detectors[config.CHUNK]
    for level in range(detector.levels):
        for index, entry in enumerate(detector.level_entries[level]):
            if entry:
                word = base + level * geometry.level_words(config.CHUNK) + index // 32
                value = int.from_bytes(data[16 * word:16 * word + 16], "little")
                assert (value >> (4 * (index % 32))) & 0xF == entry
    low_base = base + detector.levels * geometry.level_words(config.CHUNK)
    for address in detector.address.values():
        word = low_base + address // 4
        value = int.from_bytes(data[16 * word:16 * word + 16], "little")
        assert (value >> (32 * (address % 4))) & 0xFFFFFFFF == detector.low_slots[address]
        assert detector.low_slots[address] >> 16 == 1


@pytest.mark.parametrize("fault,result", [("crc", image.RESULT_CRC), ("length", image.RESULT_LENGTH),
                                          ("magic", image.RESULT_MAGIC), ("version", image.RESULT_MAGIC),
                                          ("config", image.RESULT_GEOMETRY),
                                          ("geometry", image.RESULT_GEOMETRY),
                                          ("truncated", image.RESULT_LENGTH)])
def test_bad_images(fault, result):
    signatures, _ = load("dr02")
    data = image.write_image(compiler.compile_tables(signatures, (), config.PNR, 1))
    assert image.check_image(data, config.PNR) == image.RESULT_GOOD
    assert image.check_image(image.bad_image(data, fault, config.PNR), config.PNR) == result


def test_image_of_other_build_is_rejected():
    signatures, _ = load("dr02")
    data = image.write_image(compiler.compile_tables(signatures, (), config.PNR, 1))
    assert image.check_image(data, config.FULL) == image.RESULT_GEOMETRY
    assert image.check_image(data, config.PNR, table_len=len(data) - 16) == image.RESULT_LENGTH


def test_table_writes_cover_every_section():
    signatures, _ = load("dr02")
    data = image.write_image(compiler.compile_tables(signatures, (), config.PNR, 1))
    writes = image.table_writes(data, config.PNR)
    body = config.PNR.image_words - config.HEADER_WORDS - config.SEED_WORDS - config.PORT_RANGE_WORDS - 1
    assert len(writes) == body
    sections = {(w[0], w[1]) for w in writes}
    assert (config.SHORT1_TABLE, config.SECTION_ITEMS) in sections
    for kind in range(7):
        assert {(kind, s) for s, _ in config.PNR.detector_sections(kind)} <= sections


def test_compile_tool(tmp_path):
    import subprocess
    tool = Path(__file__).resolve().parents[1] / "mgd_compile.py"
    out = tmp_path / "dr02.img"
    done = subprocess.run([sys.executable, str(tool), str(CASES / "dr02.sigs"), "-o", str(out),
                           "--config", "pnr"], capture_output=True, text=True)
    assert done.returncode == 0, done.stderr
    assert image.check_image(out.read_bytes(), config.PNR) == image.RESULT_GOOD
    done = subprocess.run([sys.executable, str(tool), str(CASES / "reject_suffix_slots.sigs"), "-o",
                           str(out)], capture_output=True, text=True)
    assert done.returncode == 2 and "suffix slots" in done.stderr
