"""Table compiler and image writer, checked by scanning the image against plain byte search."""

import dataclasses
import random
import re
import subprocess
import sys
import zlib
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "ref"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "gen"))

import gen_signatures  # noqa: E402
from mgd_ref import compiler, config, image, matcher, tribica  # noqa: E402
from mgd_ref.compiler import Rule, Signature  # noqa: E402
from mgd_ref.tribica import CapacityError  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases" / "signatures"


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
    assert lanes == matcher.lane_walk(tables, payload, [(None, None)] * 4)
    return events


def sweep(tables, scanner, seed, count=40, longest=400):
    rng = random.Random(seed)
    found = 0
    for index in range(count):
        style = matcher.PAYLOAD_STYLES[index % len(matcher.PAYLOAD_STYLES)]
        payload = matcher.make_payload(rng, tables.signatures, rng.randrange(longest), style)
        found += len(assert_agree(tables, scanner, payload))
    return found


def planted(tables, scanner, seed, count=4, per_packet=12):
    """Packets that hold whole signatures at random alignments, each found."""
    rng = random.Random(seed)
    for _ in range(count):
        chosen = rng.sample(tables.signatures, min(per_packet, len(tables.signatures)))
        payload = b"".join(bytes(rng.randrange(256) for _ in range(rng.randrange(4)))
                           + s.pattern for s in chosen)
        events = assert_agree(tables, scanner, payload)
        assert {s.sig_id for s in chosen} <= {e[2] for e in events}


def pair_item(tables, first, second):
    key = tables.chunk_ids[first] | tables.chunk_ids[second] << tables.geometry.chunk_w
    return tables.items[config.PAIR][tables.detectors[config.PAIR].address[key]]


# TriBiCa structure

@pytest.mark.parametrize("addr_w,count", [(3, 8), (9, 512), (11, 2048), (11, 700), (12, 3000),
                                           (13, 8192), (15, 32768), (16, 40960), (16, 65536)])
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


# Chain states and the step

def test_states_numbered_in_failure_tree_order():
    signatures, _ = load("nested")
    tables, _, _ = build(signatures)
    states = tables.states
    assert sorted(states.values()) == list(range(len(states)))
    for chunks, number in states.items():
        subtree = [n for c, n in states.items() if c[-len(chunks):] == chunks]
        assert subtree == list(range(number, number + len(subtree))), chunks


def test_continuation_row_holds_a_child():
    signatures, _ = load("prefixes")
    tables, _, _ = build(signatures)
    for chunks, number in tables.states.items():
        row = tables.continuation.get(number)
        children = [c for c in tables.states if len(c) == len(chunks) + 1 and c[:-1] == chunks]
        if not children:
            assert row is None
            continue
        chunk, child = row
        assert tables.state_chunks[child] in children
        assert tables.state_chunks[child][-1] == chunk.to_bytes(4, "little")


def test_nested_ranges_innermost_first():
    """AB and XAB both branch, YXAB ends in XAB and ZAB in AB, so (B, C) keeps two
    nested ranges."""
    a, b, c, d, e, x, y, z = (piece * 4 for piece in (b"A", b"B", b"C", b"D", b"E", b"X", b"Y", b"Z"))
    patterns = [a + b + c, a + b + d, x + a + b + c, x + a + b + e, y + x + a + b, z + a + b]
    signatures = [Signature(i, p) for i, p in enumerate(patterns)]
    tables, scanner, _ = build(signatures)
    _, _, _, base, count = pair_item(tables, b, c)
    inner, outer = tables.ranges[base:base + count]
    assert outer[0] <= inner[0] <= inner[1] <= outer[1] and inner != outer
    assert tables.state_chunks[inner[2]] == (x, a, b, c)
    for lead in range(4):
        events = assert_agree(tables, scanner, b"." * lead + y + x + a + b + c + z + a + b + c)
        assert {0, 2, 4, 5} <= {event[2] for event in events}


def test_dr18_common_endings_need_no_range():
    for name in ("php_endings", "shared_endings_9", "shared_endings_1000"):
        signatures, _ = load(name)
        tables, scanner, _ = build(signatures)
        assert tables.stats["ranges"] == 0, name
        assert tables.stats["pair_keys"] == len(signatures), name
        planted(tables, scanner, zlib.crc32(name.encode()))
        sweep(tables, scanner, 1, count=12, longest=600)


def test_php_endings_share_one_suffix_byte():
    signatures, _ = load("php_endings")
    tables, scanner, _ = build(signatures)
    assert tables.stats["suffix1"] == 5 and tables.stats["largest_suffix_list"] == 1
    events = assert_agree(tables, scanner, b"".join(s.pattern for s in signatures))
    assert [e[2] for e in events] == [0, 1, 2, 3, 4]


def test_dr23_seventeen_php_parents_balance_two_keys():
    signatures, _ = load("php_parents_17")
    tables, scanner, _ = build(signatures)
    counts = sorted(pair_item(tables, b".php", tail)[4] for tail in (b"?id=", b"?op="))
    assert counts == [8, 9]
    planted(tables, scanner, 17, count=6, per_packet=20)
    sweep(tables, scanner, 17, count=16)


def test_dr23_thirty_three_php_parents_rejected_by_key():
    signatures, _ = load("php_parents_33")
    with pytest.raises(CapacityError, match=r"^ranges per key: key \(2e706870, 3f(6964|6f70)3d\) "
                       r"needs 17 ranges, 16 fit"):
        compiler.compile_tables(signatures, (), config.PNR)
    compiler.compile_tables(signatures[:64], (), config.PNR)


def test_dr23_nop_runs_rejected_by_state():
    signatures, _ = load("nop_runs_36")
    with pytest.raises(CapacityError, match=r"^state list: state \d+ \(90909090( 90909090){8}\) "
                       r"ends 9 signatures, 8 fit"):
        compiler.compile_tables(signatures, (), config.PNR)
    signatures, _ = load("nop_runs_32")
    tables, scanner, _ = build(signatures)
    for length in range(0, 80):
        assert_agree(tables, scanner, b"\x90" * length)


def test_suffix_list_rejected_by_state_and_suffix():
    signatures = [Signature(m, b"\x90" * (4 * m) + b"Z") for m in range(1, 6)]
    with pytest.raises(CapacityError, match=r"^suffix list: state \d+ \(90909090( 90909090){4}\) "
                       r"and suffix 5a end 5 signatures, 4 fit"):
        compiler.compile_tables(signatures, (), config.PNR)
    tables, scanner, _ = build(signatures[:4])
    for length in range(0, 40):
        assert_agree(tables, scanner, b"\x90" * length + b"Z\x90Z")


def test_dr23_evil_nested_past_16384_entries():
    signatures, _ = load("evil_nested")
    tables, scanner, _ = build(signatures, geometry=config.FULL)
    assert tables.stats["state_list_entries"] > 16384
    assert tables.stats["output_keys"] == len(signatures)
    planted(tables, scanner, 23, count=3, per_packet=40)


def test_evil_nested_pnr():
    signatures, _ = load("evil_nested_pnr")
    tables, scanner, _ = build(signatures)
    planted(tables, scanner, 24, count=4, per_packet=40)
    sweep(tables, scanner, 24, count=12, longest=800)


def test_dr24_six_byte_signatures():
    signatures, _ = load("six_byte_8192")
    tables, scanner, _ = build(signatures, geometry=config.FULL)
    assert tables.stats["short2"] == 8192 and tables.stats["suffix2"] == 8192
    planted(tables, scanner, 8192, count=2, per_packet=60)
    signatures, _ = load("six_byte_1024")
    tables, scanner, _ = build(signatures)
    planted(tables, scanner, 1024, count=4, per_packet=60)


# Sets of the requirement's size

@pytest.mark.parametrize("length", [20, 128])
def test_dr17_distinct_chunks_full_size(length):
    patterns = gen_signatures.distinct_chunks(random.Random(length), 8192, length)
    signatures = [Signature(i, p) for i, p in enumerate(patterns)]
    tables, scanner, _ = build(signatures, geometry=config.FULL)
    assert tables.stats["states"] == 8192 * (length // 4)
    assert tables.stats["chunks"] == 16384 and tables.stats["pair_keys"] == 8192
    assert tables.stats["ranges"] == 0
    planted(tables, scanner, length, count=2, per_packet=8)


@pytest.mark.parametrize("name", ["distinct_20_pnr", "distinct_128_pnr"])
def test_dr17_distinct_chunks_pnr(name):
    signatures, _ = load(name)
    tables, scanner, _ = build(signatures)
    assert tables.stats["states"] == 1024 * (len(signatures[0].pattern) // 4)
    planted(tables, scanner, zlib.crc32(name.encode()), count=4)


def test_dr17_set_8192_full_size():
    signatures, _ = load("set_8192")
    assert len(signatures) == 8192
    exceeded, stats = compiler.census(signatures, config.FULL)
    assert not exceeded, f"limits exceeded: {exceeded}; counts {stats}"
    tables, scanner, _ = build(signatures, geometry=config.FULL)
    assert tables.stats == dict(stats, reseeds=tables.stats["reseeds"])
    found = sweep(tables, scanner, 11, count=8, longest=1500)
    assert found > 50
    planted(tables, scanner, 12, count=3, per_packet=30)


def test_census_of_set_8192_at_pnr_names_every_limit():
    signatures, _ = load("set_8192")
    exceeded, _ = compiler.census(signatures, config.PNR)
    names = {name for name, _ in exceeded}
    assert {"signature count", "chunk detector size", "short2 detector size"} <= names


# Directed and random sets

@pytest.mark.parametrize("name", ["nested", "overlap", "short", "prefixes", "dr02", "periodic",
                                  "periodic_fit", "slice_a", "slice_b"])
def test_directed_sets(name):
    signatures, port_ranges = load(name)
    tables, scanner, _ = build(signatures, port_ranges)
    assert sweep(tables, scanner, zlib.crc32(name.encode())) > 0


def test_periodic_runs_every_length():
    signatures, _ = load("periodic")
    tables, scanner, _ = build(signatures)
    for unit in (b"\x90", b"B", b"AB", b"abc", b"\x00\x01\x02\x03\x04"):
        for length in range(0, 140, 3):
            assert_agree(tables, scanner, (unit * 140)[:length])


def test_short_signatures_at_both_ends():
    signatures, _ = load("short")
    tables, scanner, _ = build(signatures)
    rng = random.Random(6)
    for signature in signatures:
        for room in range(0, 9):
            body = bytes(rng.choice(b"qwerty") for _ in range(room))
            for payload in (signature.pattern + body, body + signature.pattern):
                events = assert_agree(tables, scanner, payload)
                assert any(e[2] == signature.sig_id for e in events)


def test_whole_chunk_match_on_last_byte():
    signatures = [Signature(0, b"TAIL"), Signature(1, b"LONGTAIL"), Signature(2, b"LONGTAILS")]
    tables, scanner, _ = build(signatures)
    for lead in range(8):
        payload = b"." * lead + b"LONGTAIL"
        events = assert_agree(tables, scanner, payload)
        assert [(e[2], e[3]) for e in events] == [(0, lead + 8), (1, lead + 8)]


def test_nested_short_signatures_in_one_step():
    signatures = [Signature(i, p) for i, p in enumerate((b"a", b"ab", b"abc", b"abcd", b"bcd"))]
    tables, scanner, _ = build(signatures)
    events, _ = scanner.scan(b"abcd")
    assert [e[2] for e in events] == [0, 1, 2, 3, 4]
    assert [e[0] for e in events] == [0, 0, 0, 0, 1]
    assert [e[1] for e in events] == [0, 1, 2, 6, 2]


def test_random_dense_sets():
    """Small alphabets give dense nesting and overlap. Sets that hit a limit must name it."""
    compiled = 0
    for seed in range(40):
        rng = random.Random(seed)
        alphabet = b"ab" if seed % 3 == 0 else b"abc"
        patterns = {bytes(rng.choice(alphabet) for _ in range(rng.randint(1, 40)))
                    for _ in range(rng.choice((30, 80)))}
        signatures = [Signature(i, p) for i, p in enumerate(sorted(patterns))]
        try:
            tables, scanner, _ = build(signatures, seed=seed)
        except CapacityError as error:
            assert error.capacity in ("state list", "suffix list", "ranges per key"), error
            continue
        compiled += 1
        for _ in range(6):
            payload = bytes(rng.choice(alphabet) for _ in range(rng.randrange(300)))
            assert_agree(tables, scanner, payload)
    assert compiled >= 20


def test_random_chunk_alphabet_sets():
    """Patterns spelled in a few whole chunks, so states branch and nest at chunk level
    and pair keys carry nested ranges."""
    compiled = nested = 0
    for seed in range(40):
        rng = random.Random(100 + seed)
        pieces = [bytes([65 + i]) * 4 for i in range(rng.choice((2, 3, 4)))]
        patterns = set()
        while len(patterns) < 40:
            text = b"".join(rng.choice(pieces) for _ in range(rng.randint(1, 9)))
            patterns.add(text + pieces[0][:rng.randrange(4)])
        signatures = [Signature(i, p) for i, p in enumerate(sorted(patterns))]
        try:
            tables, scanner, _ = build(signatures, seed=seed)
        except CapacityError as error:
            assert error.capacity in ("state list", "suffix list", "ranges per key"), error
            continue
        compiled += 1
        nested += tables.stats["largest_ranges"] >= 2
        for _ in range(6):
            length = rng.randrange(120)
            payload = b"".join(rng.choice(pieces) for _ in range(length // 4 + 1))[rng.randrange(4):]
            assert_agree(tables, scanner, payload[:length])
    assert compiled >= 10 and nested >= 5, (compiled, nested)


# Rejected sets

def small(**changes):
    return dataclasses.replace(config.PNR, **changes)


def test_reject_bad_input():
    with pytest.raises(CapacityError, match="^duplicate signature"):
        compiler.compile_tables([Signature(0, b"abc"), Signature(1, b"abc")], (), config.PNR)
    with pytest.raises(CapacityError, match="^signature count"):
        compiler.compile_tables([Signature(i, b"%d" % i) for i in range(1025)], (), config.PNR)
    with pytest.raises(CapacityError, match="^signature ID"):
        compiler.compile_tables([Signature(1024, b"x")], (), config.PNR)
    with pytest.raises(CapacityError, match="^signature length"):
        compiler.compile_tables([Signature(0, b"x" * 129)], (), config.PNR)
    with pytest.raises(CapacityError, match="^port ranges"):
        compiler.compile_tables([Signature(0, b"x")], [compiler.PortRange(0, 1, 2)] * 33, config.PNR)
    with pytest.raises(CapacityError, match="^window"):
        compiler.compile_tables([Signature(0, b"x", Rule(offset=16000, depth=1000))], (), config.PNR)


def test_reject_each_table_size():
    """Shrunk geometries, so that each size limit is reached with a few signatures."""
    rng = random.Random(5)
    long = [Signature(i, rng.randbytes(40)) for i in range(8)]
    evil = [Signature(0, b"EVIL")] + [Signature(i, rng.randbytes(4) + b"EVIL") for i in range(1, 9)]
    suffixes = [Signature(i, rng.randbytes(5)) for i in range(9)]
    php = [Signature(i, p) for i, p in enumerate(gen_signatures.php_parents(4))]
    cases = [
        (long, small(state_w=6), r"^chain states: 80 > 64"),
        (long, small(chunk_w=3), r"^chunk detector size: 16 keys, 8 fit"),
        (long, small(pair_keys=7), r"^pair detector size: 8 keys, 7 fit"),
        (evil, small(output_w=3), r"^output detector size: 9 states with outputs, 8 fit"),
        (evil, small(state_list_w=4), r"^state list memory: 17 entries, 16 fit"),
        (suffixes, small(suffix_ws=(3, 10, 10)), r"^suffix1 detector size: 9 keys, 8 fit"),
        (suffixes, small(suffix_list_ws=(3, 10, 10)), r"^suffix1 list memory: 9 entries, 8 fit"),
        (php, small(range_w=1), r"^range memory: 4 ranges, 2 fit"),
        ([Signature(i, b"%02d" % i) for i in range(9)], small(short2_w=3),
         r"^short2 detector size: 9 keys, 8 fit"),
    ]
    for signatures, geometry, pattern in cases:
        with pytest.raises(CapacityError, match=pattern):
            compiler.compile_tables(signatures, (), geometry)
        names = [name for name, _ in compiler.census(signatures, geometry)[0]]
        assert re.match(pattern[1:].split(":")[0], names[0]), names


# Image layout

@pytest.mark.parametrize("geometry", [config.PNR, config.FULL], ids=["pnr", "full"])
def test_image_layout(geometry):
    signatures, port_ranges = load("slice_a")
    tables = compiler.compile_tables(signatures, port_ranges, geometry, 1)
    data = image.write_image(tables, serial=0x1234)
    assert len(data) == geometry.image_bytes
    word = [int.from_bytes(data[16 * i:16 * i + 16], "little") for i in range(4)]
    assert word[0] & 0xFFFFFFFF == 0x4D474449
    assert (word[0] >> 32) & 0xFF == 2 and (word[0] >> 40) & 0xFF == geometry.config_id
    assert (word[0] >> 64) & 0xFFFFFFFF == len(data)
    assert word[0] >> 96 == len(signatures)
    assert word[1].to_bytes(16, "little") == geometry.geometry_bytes
    assert geometry.geometry_bytes[15] == 0x84
    assert word[2] == 0x1234 and word[3] == 0
    assert int.from_bytes(data[-16:], "little") == zlib.crc32(data[:-16])
    parsed = image.read_image(data, geometry)
    assert parsed.signatures == len(signatures) and parsed.serial == 0x1234
    for kind in config.HASHED:
        levels = config.tribica_levels(geometry.addr_w(kind))
        assert parsed.seeds[kind][:levels + 1] == tables.detectors[kind].seeds
        assert parsed.seeds[kind][levels + 1:] == [0] * (config.SEED_SLOTS - levels - 1)
    for index, port_range in enumerate(port_ranges):
        assert parsed.port_ranges[index] == (1, port_range.lo, port_range.hi, port_range.group)
    assert parsed.port_ranges[len(port_ranges):] == [(0, 0, 0, 0)] * (32 - len(port_ranges))
    for kind in config.HASHED:
        assert parsed.items[kind] == tables.items[kind], config.TABLE_NAMES[kind]
    assert parsed.short1 == tables.short1
    assert parsed.continuation == tables.continuation
    assert parsed.ranges[:len(tables.ranges)] == tables.ranges
    for table, entries in tables.lists.items():
        assert parsed.lists[table][:len(entries)] == entries


def test_image_words_at_their_places():
    geometry = config.PNR
    tables = compiler.compile_tables([Signature(0, b"abcdefgh"), Signature(1, b"abcdxyzQ")], (),
                                     geometry, 1)
    data = image.write_image(tables)

    def word_at(index):
        return int.from_bytes(data[16 * index:16 * index + 16], "little")

    base = config.HEADER_WORDS + config.SEED_WORDS + config.PORT_RANGE_WORDS
    detector = tables.detectors[config.CHUNK]
    level_words = (1 << (geometry.chunk_w + 1)) // 32
    for level in range(detector.levels):
        for index, entry in enumerate(detector.level_entries[level]):
            if entry:
                value = word_at(base + level * level_words + index // 32)
                assert (value >> (4 * (index % 32))) & 0xF == entry
    low_base = base + detector.levels * level_words
    for address in detector.address.values():
        value = word_at(low_base + address // 4)
        assert (value >> (32 * (address % 4))) & 0xFFFFFFFF == detector.low_slots[address]
        assert detector.low_slots[address] >> 16 == 1

    # Plain tables follow the hashed detectors in ID order
    position = base + sum(geometry.table_words(t) for t in config.HASHED)
    starts = {}
    for table in config.PLAIN:
        starts[table] = position
        position += geometry.table_words(table)
    state = tables.states[(b"abcd",)]
    row = word_at(starts[config.CONTINUATION] + state)
    assert row & 1 and (row >> 1) & 0xFFFFFFFF in (int.from_bytes(b"efgh", "little"),
                                                    int.from_bytes(b"xyzQ", "little"))
    child = row >> 33
    assert tables.state_chunks[child][0] == b"abcd"
    entry = word_at(starts[config.STATE_LIST])
    assert entry & ((1 << geometry.sig_w) - 1) in (0, 1)
    assert entry >> geometry.sig_w == compiler.rule_bits(tables.signature(entry & 1023))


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
    for table in config.HASHED + config.PLAIN:
        assert {(table, s) for s, _ in config.PNR.table_sections(table)} <= sections
    assert max(w[2] for w in writes) < 1 << 20


def test_sram_bits_from_packed_widths():
    assert config.FULL.lane_sram_bits == 42_814_208
    assert config.PNR.lane_sram_bits == 4_796_416
    assert config.FULL.block_sram_bits == 80 * 42_814_208
    assert config.PNR.block_sram_bits == 16 * 4_796_416
    assert config.FULL.image_bytes == 11_260_752 and config.PNR.image_bytes == 1_377_104


def test_compile_tool(tmp_path):
    tool = ROOT / "dv" / "ref" / "mgd_compile.py"
    out = tmp_path / "dr02.img"
    done = subprocess.run([sys.executable, str(tool), str(CASES / "dr02.sigs"), "-o", str(out),
                           "--config", "pnr"], capture_output=True, text=True)
    assert done.returncode == 0, done.stderr
    assert image.check_image(out.read_bytes(), config.PNR) == image.RESULT_GOOD
    done = subprocess.run([sys.executable, str(tool), str(CASES / "nop_runs_36.sigs"), "-o",
                           str(out)], capture_output=True, text=True)
    assert done.returncode == 2 and "state list" in done.stderr


def test_image_is_the_same_for_the_same_seed():
    signatures, port_ranges = load("slice_a")
    first = image.write_image(compiler.compile_tables(signatures, port_ranges, config.PNR, 9))
    second = image.write_image(compiler.compile_tables(list(reversed(signatures)), port_ranges,
                                                       config.PNR, 9))
    assert first == second
    assert image.write_image(compiler.compile_tables(signatures, port_ranges, config.PNR, 10)) != first


# Item words read back through the package structs

LAYOUT_BENCH = """
module layout_bench;
  import mgd_pkg::*;
  logic [127:0] words[9];
  chunk_item_t chunk;
  short_item_t short;
  pair_item_t pair;
  range_t range;
  continuation_t row;
  output_item_t out;
  suffix_item_t suffix;
  list_entry_t entry;
  short1_item_t short1;
  initial begin
    $readmemh("words.hex", words);
    chunk = chunk_item_t'(words[0][$bits(chunk_item_t)-1:0]);
    $display("chunk %0d %0d %0d", chunk.key, chunk.start, chunk.state);
    short = short_item_t'(words[1][$bits(short_item_t)-1:0]);
    $display("short %0d %0d %0d %0d", short.key, short.out.valid, short.out.sig, short.out.rule);
    pair = pair_item_t'(words[2][$bits(pair_item_t)-1:0]);
    $display("pair %0d %0d %0d %0d %0d", pair.key, pair.two_valid, pair.two_state, pair.range_base,
             pair.range_count);
    range = range_t'(words[3][$bits(range_t)-1:0]);
    $display("range %0d %0d %0d", range.lo, range.hi, range.target);
    row = continuation_t'(words[4][$bits(continuation_t)-1:0]);
    $display("continuation %0d %0d %0d", row.valid, row.chunk, row.child);
    out = output_item_t'(words[5][$bits(output_item_t)-1:0]);
    $display("output %0d %0d %0d", out.key, out.list_base, out.list_count);
    suffix = suffix_item_t'(words[6][$bits(suffix_item_t)-1:0]);
    $display("suffix %0d %0d %0d", suffix.key, suffix.list_base, suffix.list_count);
    entry = list_entry_t'(words[7][$bits(list_entry_t)-1:0]);
    $display("entry %0d %0d", entry.sig, entry.rule);
    short1 = short1_item_t'(words[8][$bits(short1_item_t)-1:0]);
    $display("short1 %0d %0d %0d", short1.out.valid, short1.out.sig, short1.out.rule);
    $display("widths %0d %0d %0d %0d %0d %0d %0d %0d %0d", $bits(chunk_item_t), $bits(short_item_t),
             $bits(pair_item_t), $bits(range_t), $bits(continuation_t), $bits(output_item_t),
             $bits(suffix_item_t), $bits(list_entry_t), $bits(short1_item_t));
    $finish;
  end
endmodule
"""


@pytest.mark.parametrize("geometry", [config.FULL, config.PNR], ids=["full", "pnr"])
def test_item_words_match_package_structs(geometry, tmp_path):
    """Items with every field at its largest value, packed here and read by the package."""
    def top(width):
        return (1 << width) - 1

    state, rule = top(geometry.state_w), top(config.RULE_W)
    sig = top(geometry.sig_w)
    items = [
        (config.CHUNK, (0x89ABCDEF, 1, state - 5)),
        (config.SHORT2, (0xC0FFEE, (sig - 3, rule - 9))),
        (config.PAIR, (top(2 * geometry.chunk_w) - 1, 1, state - 2, top(geometry.range_w) - 4,
                       config.RANGES_PER_KEY)),
        (config.RANGE, (state - 7, state - 1, 3)),
        (config.CONTINUATION, (0xFEDCBA98, state - 11)),
        (config.OUTPUT, (state - 1, top(geometry.state_list_w) - 6, config.STATE_LIST_MAX)),
        (config.SUFFIX1, (top(geometry.suffix_key_w) - 2, top(geometry.suffix_base_w) - 1,
                          config.SUFFIX_LIST_MAX)),
        (config.STATE_LIST, (sig - 1, rule - 2)),
        (config.SHORT1_TABLE, (sig, 5)),
    ]
    words = [image.pack_item(table, item, geometry) for table, item in items]
    assert all(word >> 128 == 0 for word in words)
    (tmp_path / "words.hex").write_text("".join(f"{word:032x}\n" for word in words))
    (tmp_path / "layout_bench.sv").write_text(LAYOUT_BENCH)
    defines = ["-DMGD_CFG_PNR"] if geometry is config.PNR else []
    build_run = subprocess.run(
        ["verilator", "--binary", "-Wno-fatal", "--quiet", "-O0", "-CFLAGS", "-O0", *defines,
         str(ROOT / "rtl" / "mgd_pkg.sv"), "layout_bench.sv", "--top-module", "layout_bench",
         "-Mdir", "obj"],
        cwd=tmp_path, capture_output=True, text=True)
    assert build_run.returncode == 0, build_run.stderr
    run = subprocess.run([str(tmp_path / "obj" / "Vlayout_bench")], cwd=tmp_path, capture_output=True,
                         text=True)
    assert run.returncode == 0, run.stderr
    lines = {line.split()[0]: [int(v) for v in line.split()[1:]]
             for line in run.stdout.splitlines() if line and not line.startswith("-")}
    flat = {"chunk": list(items[0][1]), "short": [0xC0FFEE, 1, sig - 3, rule - 9],
            "pair": list(items[2][1]), "range": list(items[3][1]),
            "continuation": [1] + list(items[4][1]), "output": list(items[5][1]),
            "suffix": list(items[6][1]), "entry": list(items[7][1]), "short1": [1, sig, 5]}
    for name, values in flat.items():
        assert lines[name] == values, name
    widths = [geometry.item_w(t) for t in (config.CHUNK, config.SHORT2, config.PAIR, config.RANGE,
                                           config.CONTINUATION, config.OUTPUT, config.SUFFIX1,
                                           config.STATE_LIST, config.SHORT1_TABLE)]
    assert lines["widths"] == widths
