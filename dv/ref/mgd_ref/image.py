"""Table image writer and reader, bad images for tests, and a table-driven scan."""

import zlib
from dataclasses import dataclass

from . import config
from .config import (CHUNK, CONTINUATION, HASHED, OUTPUT, PAIR, PLAIN, RANGE, SECTION_ITEMS,
                     SECTION_LOW, SHORT1_TABLE, SHORT2, SHORT3, STATE_LIST, SUFFIX1, SUFFIX1_LIST,
                     SUFFIX2, SUFFIX3, WORD_BITS, WORD_BYTES)
from .tribica import Detector

RESULT_GOOD = 1
RESULT_MAGIC = 2
RESULT_GEOMETRY = 3
RESULT_LENGTH = 4
RESULT_CRC = 5
WORD_MASK = (1 << WORD_BITS) - 1
LIST_TABLES = (STATE_LIST, SUFFIX1_LIST, SUFFIX1_LIST + 1, SUFFIX1_LIST + 2)
SUFFIX_DETECTORS = (SUFFIX1, SUFFIX2, SUFFIX3)


class ImageError(Exception):
    def __init__(self, result, detail):
        super().__init__(detail)
        self.result = result


def _field(value, offset, width):
    return (value >> offset) & ((1 << width) - 1)


# Item packing, fields from bit 0 up as in mgd_pkg

def pack_output(output, geometry):
    if output is None:
        return 0
    sig, rule = output
    return 1 | sig << 1 | rule << (1 + geometry.sig_w)


def unpack_output(bits, geometry):
    if not bits & 1:
        return None
    return _field(bits, 1, geometry.sig_w), _field(bits, 1 + geometry.sig_w, config.RULE_W)


def _list_fields(table, geometry):
    """(key width, base width, count width) of an output or suffix item."""
    if table == OUTPUT:
        return geometry.state_w, geometry.state_list_w, config.count_w(config.STATE_LIST_MAX)
    return geometry.suffix_key_w, geometry.suffix_base_w, config.count_w(config.SUFFIX_LIST_MAX)


def pack_item(table, item, geometry):
    state_w = geometry.state_w
    if table == CHUNK:
        key, start, state = item
        return key | start << 32 | state << 33
    if table in (SHORT2, SHORT3):
        key, output = item
        return key | pack_output(output, geometry) << config.SHORT_KEY_W
    if table == SHORT1_TABLE:
        return pack_output(item, geometry)
    if table == PAIR:
        key, two_valid, two_state, base, count = item
        offset = 2 * geometry.chunk_w
        return (key | two_valid << offset | two_state << (offset + 1)
                | base << (offset + 1 + state_w) | count << (offset + 1 + state_w + geometry.range_w))
    if table == RANGE:
        lo, hi, target = item
        return lo | hi << state_w | target << (2 * state_w)
    if table == CONTINUATION:
        chunk, child = item
        return 1 | chunk << 1 | child << 33
    if table in (OUTPUT,) + SUFFIX_DETECTORS:
        key, base, count = item
        key_w, base_w, _ = _list_fields(table, geometry)
        return key | base << key_w | count << (key_w + base_w)
    sig, rule = item
    return sig | rule << geometry.sig_w


def unpack_item(table, bits, geometry):
    """The item tuple, or None for an empty word of a plain table."""
    state_w = geometry.state_w
    if table == CHUNK:
        return _field(bits, 0, 32), _field(bits, 32, 1), _field(bits, 33, state_w)
    if table in (SHORT2, SHORT3):
        return (_field(bits, 0, config.SHORT_KEY_W),
                unpack_output(bits >> config.SHORT_KEY_W, geometry))
    if table == SHORT1_TABLE:
        return unpack_output(bits, geometry)
    if table == PAIR:
        offset = 2 * geometry.chunk_w
        return (_field(bits, 0, offset), _field(bits, offset, 1),
                _field(bits, offset + 1, state_w),
                _field(bits, offset + 1 + state_w, geometry.range_w),
                _field(bits, offset + 1 + state_w + geometry.range_w,
                       config.count_w(config.RANGES_PER_KEY)))
    if table == RANGE:
        return _field(bits, 0, state_w), _field(bits, state_w, state_w), _field(bits, 2 * state_w, state_w)
    if table == CONTINUATION:
        if not bits & 1:
            return None
        return _field(bits, 1, 32), _field(bits, 33, state_w)
    if table in (OUTPUT,) + SUFFIX_DETECTORS:
        key_w, base_w, count_w = _list_fields(table, geometry)
        return _field(bits, 0, key_w), _field(bits, key_w, base_w), _field(bits, key_w + base_w, count_w)
    return _field(bits, 0, geometry.sig_w), _field(bits, geometry.sig_w, config.RULE_W)


# Writer

def _header(geometry, length, signatures, serial):
    word0 = (config.MAGIC | config.FORMAT_VERSION << 32 | geometry.config_id << 40
             | length << 64 | signatures << 96)
    word1 = int.from_bytes(geometry.geometry_bytes, "little")
    return [word0, word1, serial & 0xFFFFFFFF, 0]


def _seed_words(seeds):
    words = [0] * config.SEED_WORDS
    for detector, slots in enumerate(seeds):
        for slot, seed in enumerate(slots):
            words[2 * detector + slot // 4] |= seed << (32 * (slot % 4))
    return words


def _port_range_words(port_ranges):
    words = [0] * config.PORT_RANGE_WORDS
    for index, port_range in enumerate(port_ranges):
        words[index] = (port_range.valid | port_range.lo << 1 | port_range.hi << 17
                        | port_range.group << 33)
    return words


def detector_words(kind, detector, items, geometry):
    """Word lists of one hashed detector: level sections, low section, items."""
    sections = []
    for level in range(detector.levels):
        words = [0] * ((1 << (detector.addr_w + 1)) // 32)
        for index, entry in enumerate(detector.level_entries[level]):
            if entry:
                words[index // 32] |= entry << (4 * (index % 32))
        sections.append((level, words))
    low = [0] * ((1 << detector.addr_w) // 4)
    for index, slot in enumerate(detector.low_slots):
        if slot:
            low[index // 4] |= slot << (32 * (index % 4))
    sections.append((SECTION_LOW, low))
    item_words = [0] * (1 << detector.addr_w)
    for address, item in items.items():
        item_words[address] = pack_item(kind, item, geometry)
    sections.append((SECTION_ITEMS, item_words))
    return sections


def plain_words(table, tables):
    geometry = tables.geometry
    words = [0] * (1 << geometry.addr_w(table))
    if table == SHORT1_TABLE:
        rows = enumerate(tables.short1)
    elif table == CONTINUATION:
        rows = tables.continuation.items()
    elif table == RANGE:
        rows = enumerate(tables.ranges)
    else:
        rows = enumerate(tables.lists[table])
    for index, item in rows:
        if item is not None:
            words[index] = pack_item(table, item, geometry)
    return words


def _to_bytes(words):
    return b"".join(word.to_bytes(WORD_BYTES, "little") for word in words)


def _seal(body_words):
    body = _to_bytes(body_words)
    return body + (zlib.crc32(body) & 0xFFFFFFFF).to_bytes(WORD_BYTES, "little")


def write_image(tables, serial=0):
    """The image bytes of compiled tables, trailer and CRC included."""
    geometry = tables.geometry
    words = _header(geometry, geometry.image_bytes, len(tables.signatures), serial)
    words += _seed_words(tables.seeds)
    words += _port_range_words(tables.port_ranges)
    for kind in HASHED:
        for _, section in detector_words(kind, tables.detectors[kind], tables.items[kind], geometry):
            words += section
    for table in PLAIN:
        words += plain_words(table, tables)
    image = _seal(words)
    assert len(image) == geometry.image_bytes
    return image


def bad_image(image, fault, geometry):
    """A copy of a good image with one fault, CRC resealed unless the fault is the CRC."""
    words = [int.from_bytes(image[i:i + WORD_BYTES], "little")
             for i in range(0, len(image) - WORD_BYTES, WORD_BYTES)]
    if fault == "crc":
        return image[:-2 * WORD_BYTES] + bytes([image[-2 * WORD_BYTES] ^ 1]) + image[1 - 2 * WORD_BYTES:]
    if fault == "truncated":
        return image[:-WORD_BYTES]
    if fault == "magic":
        words[0] ^= 1
    elif fault == "version":
        words[0] ^= 3 << 32
    elif fault == "config":
        words[0] ^= 1 << 40
    elif fault == "geometry":
        words[1] ^= 1 << 120
    elif fault == "length":
        words[0] += WORD_BYTES << 64
    else:
        raise ValueError(fault)
    return _seal(words)


# Reader

@dataclass
class ParsedImage:
    geometry: config.Geometry
    signatures: int
    serial: int
    seeds: list
    port_ranges: list
    detectors: list
    items: list
    short1: list
    continuation: dict
    ranges: list
    lists: dict


def check_image(image, geometry, table_len=None):
    """The table manager's result code for this image."""
    try:
        read_image(image, geometry, table_len, header_only=True)
    except ImageError as error:
        return error.result
    return RESULT_GOOD


def _words(image):
    return [int.from_bytes(image[i:i + WORD_BYTES], "little") for i in range(0, len(image), WORD_BYTES)]


def read_image(image, geometry, table_len=None, header_only=False):
    """Every table of an image, after the checks of the table manager."""
    if len(image) < 2 * WORD_BYTES or len(image) % WORD_BYTES:
        raise ImageError(RESULT_LENGTH, "image is not a whole number of words")
    word0 = int.from_bytes(image[:WORD_BYTES], "little")
    word1 = int.from_bytes(image[WORD_BYTES:2 * WORD_BYTES], "little")
    if _field(word0, 0, 32) != config.MAGIC or _field(word0, 32, 8) != config.FORMAT_VERSION:
        raise ImageError(RESULT_MAGIC, "bad magic or format version")
    if (_field(word0, 40, 8) != geometry.config_id
            or word1 != int.from_bytes(geometry.geometry_bytes, "little")):
        raise ImageError(RESULT_GEOMETRY, "configuration or geometry differs")
    length = _field(word0, 64, 32)
    expected = table_len if table_len is not None else len(image)
    if length != geometry.image_bytes or length != expected or len(image) != length:
        raise ImageError(RESULT_LENGTH, f"length {length}, geometry gives {geometry.image_bytes}")
    trailer = int.from_bytes(image[-WORD_BYTES:], "little")
    if zlib.crc32(image[:-WORD_BYTES]) & 0xFFFFFFFF != trailer:
        raise ImageError(RESULT_CRC, "CRC mismatch")
    if header_only:
        return None

    words = _words(image)
    position = config.HEADER_WORDS
    seed_words = words[position:position + config.SEED_WORDS]
    seeds = [[_field(seed_words[2 * d + s // 4], 32 * (s % 4), 32) for s in range(config.SEED_SLOTS)]
             for d in range(len(HASHED))]
    position += config.SEED_WORDS
    port_ranges = []
    for word in words[position:position + config.PORT_RANGE_WORDS]:
        port_ranges.append((_field(word, 0, 1), _field(word, 1, 16), _field(word, 17, 16),
                            _field(word, 33, 4)))
    position += config.PORT_RANGE_WORDS

    detectors, items = [], []
    for kind in HASHED:
        detector = Detector(geometry.addr_w(kind))
        detector.seeds = seeds[kind][:detector.levels + 1]
        kind_items = {}
        for section, count in geometry.detector_sections(kind):
            part = words[position:position + count]
            position += count
            if section == SECTION_LOW:
                for index, word in enumerate(part):
                    for slot in range(4):
                        if word:
                            detector.low_slots[4 * index + slot] = _field(word, 32 * slot, 32)
            elif section == SECTION_ITEMS:
                for address, word in enumerate(part):
                    if word:
                        item = unpack_item(kind, word, geometry)
                        kind_items[address] = item
                        detector.keys[address] = item[0]
            else:
                entries = detector.level_entries[section]
                for index, word in enumerate(part):
                    if word:
                        for slot in range(32):
                            entries[32 * index + slot] = _field(word, 4 * slot, 4)
        detectors.append(detector)
        items.append(kind_items)

    plain = {}
    for table in PLAIN:
        count = 1 << geometry.addr_w(table)
        plain[table] = words[position:position + count]
        position += count
    assert position == len(words) - 1
    short1 = [unpack_output(word, geometry) for word in plain[SHORT1_TABLE]]
    continuation = {state: unpack_item(CONTINUATION, word, geometry)
                    for state, word in enumerate(plain[CONTINUATION]) if word}
    ranges = [unpack_item(RANGE, word, geometry) for word in plain[RANGE]]
    lists = {table: [unpack_item(table, word, geometry) for word in plain[table]]
             for table in LIST_TABLES}
    return ParsedImage(geometry, _field(word0, 96, 32), _field(words[2], 0, 32), seeds,
                       port_ranges, detectors, items, short1, continuation, ranges, lists)


def table_writes(image, geometry):
    """(table_id, section, word, data) for every word the table manager broadcasts."""
    words = _words(image)
    position = config.HEADER_WORDS + config.SEED_WORDS + config.PORT_RANGE_WORDS
    writes = []
    for table in HASHED + PLAIN:
        for section, count in geometry.table_sections(table):
            for index in range(count):
                writes.append((table, section, index, words[position + index]))
            position += count
    return writes


# Table-driven scan

class TableScanner:
    """Runs the specification's per-lane step and output lookups over the tables of an image.

    A lane is (state, chunk ID), with None for the root and for no chunk."""

    def __init__(self, parsed):
        self.parsed = parsed
        self.geometry = parsed.geometry
        self.cache = [dict() for _ in HASHED]

    def lookup(self, kind, key):
        """(address, item) of a hashed detector, or None on a miss."""
        cache = self.cache[kind]
        if key not in cache:
            address = self.parsed.detectors[kind].lookup(key)
            cache[key] = None if address is None else (address, self.parsed.items[kind][address])
        return cache[key]

    def step(self, state, previous, chunk):
        """New state and chunk ID of a lane for the 4 bytes of chunk (an int)."""
        hit = self.lookup(CHUNK, chunk)
        chunk_id = None if hit is None else hit[0]
        if state is not None:
            row = self.parsed.continuation.get(state)
            if row is not None and row[0] == chunk:
                return row[1], chunk_id
        if previous is not None and hit is not None:
            pair = self.lookup(PAIR, previous | chunk_id << self.geometry.chunk_w)
            if pair is not None:
                _, two_valid, two_state, base, count = pair[1]
                for lo, hi, target in self.parsed.ranges[base:base + count]:
                    if state is not None and lo <= state <= hi:
                        return target, chunk_id
                if two_valid:
                    return two_state, chunk_id
        if hit is not None and hit[1][1]:
            return hit[1][2], chunk_id
        return None, chunk_id

    def _list(self, table, base, count):
        return self.parsed.lists[table][base:base + count]

    def scan(self, stream, carried=0, lanes_in=None):
        """Events (step, kind, sig, end offset, rule) in scan order and the lanes at the end."""
        geometry = self.geometry
        state_w = geometry.state_w
        length = len(stream)
        lanes = list(lanes_in) if lanes_in else [(None, None)] * 4
        events = []

        def emit(position, kind, sig, rule, end):
            if end > carried:
                events.append((position, kind, sig, end - carried, rule))

        for position in range(length):
            lane = position % 4
            state, previous = lanes[lane]
            output = self.parsed.short1[stream[position]]
            if output is not None:
                emit(position, config.KIND_SHORT1, output[0], output[1], position + 1)
            shorts = {1: stream[position]}
            for width, kind in ((2, SHORT2), (3, SHORT3)):
                if position + width <= length:
                    hit = self.lookup(kind, int.from_bytes(stream[position:position + width], "little"))
                    if hit is not None:
                        shorts[width] = hit[0]
                        if hit[1][1] is not None:
                            emit(position, width - 1, hit[1][1][0], hit[1][1][1], position + width)
            if state is not None:
                for width, kind in zip((1, 2, 3), SUFFIX_DETECTORS):
                    if width not in shorts or position + width > length:
                        continue
                    entry = self.lookup(kind, state | shorts[width] << state_w)
                    if entry is None:
                        continue
                    _, base, count = entry[1]
                    for sig, rule in self._list(SUFFIX1_LIST + width - 1, base, count):
                        emit(position, config.KIND_SUFFIX1 + width - 1, sig, rule, position + width)
            if position + 4 > length:
                continue
            chunk = int.from_bytes(stream[position:position + 4], "little")
            new_state, chunk_id = self.step(state, previous, chunk)
            if new_state is not None:
                entry = self.lookup(OUTPUT, new_state)
                if entry is not None:
                    _, base, count = entry[1]
                    for sig, rule in self._list(STATE_LIST, base, count):
                        emit(position, config.KIND_STATE, sig, rule, position + 4)
            lanes[lane] = (new_state, chunk_id)
        return sorted(events), lanes
