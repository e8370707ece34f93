"""Table image writer and reader, bad images for tests, and a table-driven scan."""

import zlib
from dataclasses import dataclass

from . import config
from .config import (CHUNK, PAIR, SECTION_ITEMS, SECTION_LOW, SHORT2, SHORT3, SUFFIX1, SUFFIX2,
                     SUFFIX3, WORD_BITS, WORD_BYTES)
from .tribica import Detector

RESULT_GOOD = 1
RESULT_MAGIC = 2
RESULT_GEOMETRY = 3
RESULT_LENGTH = 4
RESULT_CRC = 5
WORD_MASK = (1 << WORD_BITS) - 1


class ImageError(Exception):
    def __init__(self, result, detail):
        super().__init__(detail)
        self.result = result


def _field(value, offset, width):
    return (value >> offset) & ((1 << width) - 1)


# Item packing

def pack_output(output, geometry):
    if output is None:
        return 0
    sig, rule = output
    return 1 | sig << 1 | rule << (1 + geometry.sig_w)


def unpack_output(bits, geometry):
    if not bits & 1:
        return None
    return _field(bits, 1, geometry.sig_w), _field(bits, 1 + geometry.sig_w, config.RULE_W)


def pack_item(kind, item, geometry):
    state_w = geometry.state_w
    if kind == CHUNK:
        key, first, output = item
        return key | first << 32 | pack_output(output, geometry) << 33
    if kind in (SHORT2, SHORT3):
        key, output = item
        return key | pack_output(output, geometry) << 24
    if kind == PAIR:
        key, default, slots = item
        bits = key | default << (2 * geometry.chunk_w)
        base = 2 * geometry.chunk_w + state_w
        for index, slot in enumerate(slots):
            if slot[0] == "exception":
                _, lo, hi, target, relative = slot
                payload, is_output = target | relative << state_w, 0
            else:
                _, lo, hi, sig, rule = slot
                payload, is_output = sig | rule << geometry.sig_w, 1
            packed = 1 | is_output << 1 | lo << 2 | hi << (2 + state_w) | payload << (2 + 2 * state_w)
            bits |= packed << (base + index * geometry.pair_slot_w)
        return bits
    key, slots = item
    bits = key
    for index, (lo, hi, sig, rule) in enumerate(slots):
        packed = (1 | lo << 1 | hi << (1 + state_w) | sig << (1 + 2 * state_w)
                  | rule << (1 + 2 * state_w + geometry.sig_w))
        bits |= packed << (geometry.suffix_key_w + index * geometry.suffix_slot_w)
    return bits


def unpack_item(kind, bits, geometry):
    state_w = geometry.state_w
    if kind == CHUNK:
        return (_field(bits, 0, 32), _field(bits, 32, 1),
                unpack_output(bits >> 33, geometry))
    if kind in (SHORT2, SHORT3):
        return _field(bits, 0, 24), unpack_output(bits >> 24, geometry)
    if kind == PAIR:
        key = _field(bits, 0, 2 * geometry.chunk_w)
        default = _field(bits, 2 * geometry.chunk_w, state_w)
        base = 2 * geometry.chunk_w + state_w
        slots = []
        for index in range(geometry.pair_slots):
            slot = _field(bits, base + index * geometry.pair_slot_w, geometry.pair_slot_w)
            if not slot & 1:
                slots.append(None)
                continue
            lo, hi = _field(slot, 2, state_w), _field(slot, 2 + state_w, state_w)
            payload = slot >> (2 + 2 * state_w)
            if slot & 2:
                slots.append(("output", lo, hi, _field(payload, 0, geometry.sig_w),
                              _field(payload, geometry.sig_w, config.RULE_W)))
            else:
                slots.append(("exception", lo, hi, _field(payload, 0, state_w),
                              _field(payload, state_w, 1)))
        return key, default, slots
    key = _field(bits, 0, geometry.suffix_key_w)
    slots = []
    for index in range(geometry.suffix_slots):
        slot = _field(bits, geometry.suffix_key_w + index * geometry.suffix_slot_w,
                      geometry.suffix_slot_w)
        if not slot & 1:
            slots.append(None)
            continue
        slots.append((_field(slot, 1, state_w), _field(slot, 1 + state_w, state_w),
                      _field(slot, 1 + 2 * state_w, geometry.sig_w),
                      _field(slot, 1 + 2 * state_w + geometry.sig_w, config.RULE_W)))
    return key, slots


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
    """Word lists of one detector: level sections, low section, items."""
    sections = []
    for level in range(detector.levels):
        words = [0] * geometry.level_words(kind)
        for index, entry in enumerate(detector.level_entries[level]):
            if entry:
                words[index // 32] |= entry << (4 * (index % 32))
        sections.append((level, words))
    low = [0] * geometry.low_words(kind)
    for index, slot in enumerate(detector.low_slots):
        low[index // 4] |= slot << (32 * (index % 4))
    sections.append((SECTION_LOW, low))
    per_item = geometry.item_words(kind)
    item_words = [0] * ((1 << detector.addr_w) * per_item)
    for address, item in items.items():
        bits = pack_item(kind, item, geometry)
        for part in range(per_item):
            item_words[address * per_item + part] = (bits >> (WORD_BITS * part)) & WORD_MASK
    sections.append((SECTION_ITEMS, item_words))
    return sections


def _to_bytes(words):
    return b"".join(word.to_bytes(WORD_BYTES, "little") for word in words)


def _seal(body_words):
    body = _to_bytes(body_words)
    return body + (zlib.crc32(body) & 0xFFFFFFFF).to_bytes(WORD_BYTES, "little")


def write_image(tables, serial=0):
    geometry = tables.geometry
    words = _header(geometry, geometry.image_bytes, len(tables.signatures), serial)
    words += _seed_words(tables.seeds)
    words += _port_range_words(tables.port_ranges)
    for kind in range(7):
        for _, section in detector_words(kind, tables.detectors[kind], tables.items[kind], geometry):
            words += section
    words += [pack_output(output, geometry) for output in tables.short1]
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
        words[1] ^= 1 << 56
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


def check_image(image, geometry, table_len=None):
    """The table manager's result code for this image."""
    try:
        read_image(image, geometry, table_len)
    except ImageError as error:
        return error.result
    return RESULT_GOOD


def read_image(image, geometry, table_len=None):
    if len(image) < 2 * WORD_BYTES or len(image) % WORD_BYTES:
        raise ImageError(RESULT_LENGTH, "image is not a whole number of words")
    words = [int.from_bytes(image[i:i + WORD_BYTES], "little")
             for i in range(0, len(image), WORD_BYTES)]
    word0 = words[0]
    if _field(word0, 0, 32) != config.MAGIC or _field(word0, 32, 8) != config.FORMAT_VERSION:
        raise ImageError(RESULT_MAGIC, "bad magic or format version")
    if (_field(word0, 40, 8) != geometry.config_id
            or _field(words[1], 0, 64) != int.from_bytes(geometry.geometry_bytes, "little")):
        raise ImageError(RESULT_GEOMETRY, "configuration or geometry differs")
    length = _field(word0, 64, 32)
    expected = table_len if table_len is not None else len(image)
    if length != geometry.image_bytes or length != expected or len(image) != length:
        raise ImageError(RESULT_LENGTH, f"length {length}, geometry gives {geometry.image_bytes}")
    if zlib.crc32(image[:-WORD_BYTES]) & 0xFFFFFFFF != words[-1]:
        raise ImageError(RESULT_CRC, "CRC mismatch")

    position = config.HEADER_WORDS
    seed_words = words[position:position + config.SEED_WORDS]
    seeds = [[_field(seed_words[2 * d + s // 4], 32 * (s % 4), 32) for s in range(config.SEED_SLOTS)]
             for d in range(7)]
    position += config.SEED_WORDS
    port_ranges = []
    for word in words[position:position + config.PORT_RANGE_WORDS]:
        port_ranges.append((_field(word, 0, 1), _field(word, 1, 16), _field(word, 17, 16),
                            _field(word, 33, 4)))
    position += config.PORT_RANGE_WORDS

    detectors, items = [], []
    for kind in range(7):
        detector = Detector(geometry.addr_w(kind))
        detector.seeds = seeds[kind][:detector.levels + 1]
        kind_items = {}
        for section, count in geometry.detector_sections(kind):
            chunk = words[position:position + count]
            position += count
            if section == SECTION_LOW:
                detector.low_slots = [_field(chunk[i // 4], 32 * (i % 4), 32)
                                      for i in range(1 << detector.addr_w)]
            elif section == SECTION_ITEMS:
                per_item = geometry.item_words(kind)
                for address in range(1 << detector.addr_w):
                    bits = 0
                    for part in range(per_item):
                        bits |= chunk[address * per_item + part] << (WORD_BITS * part)
                    item = unpack_item(kind, bits, geometry)
                    kind_items[address] = item
                    detector.keys[address] = item[0]
            else:
                detector.level_entries[section] = [
                    _field(chunk[i // 32], 4 * (i % 32), 4) for i in range(1 << (detector.addr_w + 1))]
        detectors.append(detector)
        items.append(kind_items)
    short1 = [unpack_output(word, geometry) for word in words[position:position + 256]]
    position += 256
    assert position == len(words) - 1
    return ParsedImage(geometry, _field(word0, 96, 32), _field(words[2], 0, 32), seeds,
                       port_ranges, detectors, items, short1)


def table_writes(image, geometry):
    """(table_id, section, word, data) for every word the table manager routes to a slice."""
    words = [int.from_bytes(image[i:i + WORD_BYTES], "little")
             for i in range(0, len(image), WORD_BYTES)]
    position = config.HEADER_WORDS + config.SEED_WORDS + config.PORT_RANGE_WORDS
    writes = []
    for kind in range(7):
        for section, count in geometry.detector_sections(kind):
            for index in range(count):
                writes.append((kind, section, index, words[position + index]))
            position += count
    for index in range(256):
        writes.append((config.SHORT1_TABLE, SECTION_ITEMS, index, words[position + index]))
    return writes


# Table-driven scan

class TableScanner:
    """Runs the specification's per-lane step over the tables read back from an image."""

    def __init__(self, parsed):
        self.parsed = parsed
        self.geometry = parsed.geometry
        self.cache = [dict() for _ in range(7)]

    def lookup(self, kind, key):
        cache = self.cache[kind]
        if key not in cache:
            address = self.parsed.detectors[kind].lookup(key)
            cache[key] = None if address is None else (address, self.parsed.items[kind][address])
        return cache[key]

    def step(self, state, previous, current):
        """New state and the pair entry used for outputs (None when not looked up)."""
        geometry = self.geometry
        root = geometry.root
        if current is None:
            return root, None
        address, (_, first, _) = current
        one = address if first else root
        if state == root or previous is None:
            return one, None
        pair = self.lookup(PAIR, previous | address << geometry.chunk_w)
        if pair is None:
            return one, None
        _, default, slots = pair[1]
        for slot in slots:
            if slot is not None and slot[0] == "exception":
                _, lo, hi, target, relative = slot
                if lo <= state <= hi:
                    if relative:
                        return (state + target) % (1 << geometry.state_w), pair
                    return target, pair
        return default, pair

    def scan(self, stream, carried=0, lanes_in=None):
        """Events (step, kind, sig, end offset, rule) and per-lane (state, last chunk) at the end."""
        geometry = self.geometry
        root = geometry.root
        chunk_w = geometry.chunk_w
        length = len(stream)
        lanes = list(lanes_in) if lanes_in else [(root, None)] * 4
        events = []

        def emit(position, kind, output, end):
            if output is not None and end > carried:
                events.append((position, kind, output[0], end - carried, output[1]))

        for position in range(length):
            lane = position % 4
            state, previous = lanes[lane]
            emit(position, 0, self.parsed.short1[stream[position]], position + 1)
            shorts = {1: stream[position]}
            for width, kind in ((2, SHORT2), (3, SHORT3)):
                if position + width <= length:
                    hit = self.lookup(kind, int.from_bytes(stream[position:position + width], "little"))
                    if hit is not None:
                        shorts[width] = hit[0]
                        emit(position, width - 1, hit[1][1], position + width)
            if previous is not None and state != root:
                for width, kind in ((1, SUFFIX1), (2, SUFFIX2), (3, SUFFIX3)):
                    if width not in shorts or position + width > length:
                        continue
                    entry = self.lookup(kind, previous | shorts[width] << chunk_w)
                    if entry is None:
                        continue
                    for slot in entry[1][1]:
                        if slot is not None and slot[0] <= state <= slot[1]:
                            emit(position, 2 + width, (slot[2], slot[3]), position + width)
            if position + 4 > length:
                continue
            current = self.lookup(CHUNK, int.from_bytes(stream[position:position + 4], "little"))
            if current is not None:
                emit(position, 6, current[1][2], position + 4)
            new_state, pair = self.step(state, previous, current)
            if pair is None and current is not None and previous is not None:
                pair = self.lookup(PAIR, previous | current[0] << chunk_w)
            if pair is not None and new_state != root:
                for slot in pair[1][2]:
                    if slot is not None and slot[0] == "output" and slot[1] <= new_state <= slot[2]:
                        emit(position, 7, (slot[3], slot[4]), position + 4)
            lanes[lane] = (new_state, None if current is None else current[0])
        return sorted(events), lanes
