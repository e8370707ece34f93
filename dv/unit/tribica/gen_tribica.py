#!/usr/bin/env python3
"""Writes TriBiCa detector images and lookup lists for the lookup unit test.

Image words that are zero are left out of the files, and the testbench writes
zero for every word it does not find.

The builder partitions random keys level by level and reseeds a level when a
node cannot be split, then a separate lookup routine walks the built tables as
the interface specification describes and gives the expected results.
"""

import argparse
import random
from pathlib import Path

MASK32 = 0xFFFFFFFF
TAG_W = 16
LEVEL_BITS = 2
SECTION_LOW = 14
SECTION_ITEMS = 15
WORD_BITS = 128
PROBE_MEMBERS = 300


def tribica_hash(key, seed):
    x = (key ^ seed) & MASK32
    x = (x + (x << 10)) & MASK32
    x ^= x >> 6
    x = (x + (x << 3)) & MASK32
    x ^= x >> 11
    x = (x + (x << 15)) & MASK32
    x ^= x >> 13
    return x


class Geometry:
    def __init__(self, addr_w, key_bits, item_w):
        self.addr_w = addr_w
        self.key_bits = key_bits
        self.levels = (addr_w - 3) // LEVEL_BITS
        self.low_bits = addr_w - LEVEL_BITS * self.levels
        self.item_w = item_w
        self.item_words = (item_w + WORD_BITS - 1) // WORD_BITS

    def bin_w(self, level):
        return self.addr_w + 1 - LEVEL_BITS * level


class Detector:
    """Built tables of one detector image."""

    def __init__(self, geo):
        self.geo = geo
        self.seeds = [0] * (geo.levels + 1)
        entries = 1 << (geo.addr_w + 1)
        self.level_data = [[0] * entries for _ in range(geo.levels)]
        self.level_next = [[0] * entries for _ in range(geo.levels)]
        self.low_valid = [0] * (1 << geo.addr_w)
        self.low_tag = [0] * (1 << geo.addr_w)
        self.items = [0] * (1 << geo.addr_w)
        self.reseeds = 0
        self.traps = 0


def partition_level(geo, level, seed, nodes):
    """Splits every node's keys into four children, or returns None."""
    bin_w = geo.bin_w(level)
    child_capacity = 1 << (geo.addr_w - LEVEL_BITS * level - LEVEL_BITS)
    placed = {}
    children = {}
    for node, keys in nodes.items():
        bins = {}
        for key in keys:
            bins.setdefault(tribica_hash(key, seed) >> (32 - bin_w), []).append(key)
        load = [0, 0, 0, 0]
        for bin_index, members in sorted(bins.items(), key=lambda b: -len(b[1])):
            child = min(range(4), key=lambda c: load[c])
            if load[child] + len(members) > child_capacity:
                return None
            load[child] += len(members)
            placed[(node, bin_index)] = child
            children.setdefault(node * 4 + child, []).extend(members)
    return placed, children


def build(geo, keys, rng, garbage):
    det = Detector(geo)
    nodes = {0: list(keys)}
    for level in range(geo.levels):
        while True:
            seed = rng.getrandbits(32)
            result = partition_level(geo, level, seed, nodes)
            if result is not None:
                break
            det.reseeds += 1
        placed, nodes = result
        det.seeds[level] = seed
        bin_w = geo.bin_w(level)
        if garbage:
            # next-node bits of empty bins are don't-care
            det.level_next[level] = [rng.getrandbits(2) for _ in det.level_next[level]]
        for (node, bin_index), child in placed.items():
            index = (node << bin_w) | bin_index
            det.level_data[level][index] = 1
            det.level_next[level][index] = child

    slots = 1 << geo.low_bits
    while True:
        seed = rng.getrandbits(32)
        tags_ok = all(
            len({tribica_hash(k, seed) >> (32 - TAG_W) for k in members}) == len(members)
            for members in nodes.values())
        if tags_ok:
            break
        det.reseeds += 1
    det.seeds[geo.levels] = seed
    if garbage:
        det.low_tag = [rng.getrandbits(TAG_W) for _ in det.low_tag]
    placement = {}
    for node, members in nodes.items():
        assert len(members) <= slots
        for key, slot in zip(members, rng.sample(range(slots), len(members))):
            address = node * slots + slot
            det.low_valid[address] = 1
            det.low_tag[address] = tribica_hash(key, seed) >> (32 - TAG_W)
            placement[key] = address
    return det, placement


def lookup(det, key):
    geo = det.geo
    node = 0
    for level in range(geo.levels):
        bin_w = geo.bin_w(level)
        index = node * (1 << bin_w) + (tribica_hash(key, det.seeds[level]) >> (32 - bin_w))
        if not det.level_data[level][index]:
            return None
        node = node * 4 + det.level_next[level][index]
    tag = tribica_hash(key, det.seeds[geo.levels]) >> (32 - TAG_W)
    slots = 1 << geo.low_bits
    for slot in range(slots):
        address = node * slots + slot
        if det.low_valid[address] and det.low_tag[address] == tag:
            break
    else:
        return None
    key_mask = (1 << geo.key_bits) - 1
    if det.items[address] & key_mask != key:
        return None
    return address


def image_words(det):
    """Yields (section, word, data) in broadcast order."""
    geo = det.geo
    for level in range(geo.levels):
        entries = len(det.level_data[level])
        for word in range(entries // 32):
            data = 0
            for i in range(32):
                index = word * 32 + i
                entry = det.level_data[level][index] | (det.level_next[level][index] << 1)
                data |= entry << (4 * i)
            yield level, word, data
    for word in range((1 << geo.addr_w) // 4):
        data = 0
        for i in range(4):
            slot = word * 4 + i
            data |= (det.low_tag[slot] | (det.low_valid[slot] << 16)) << (32 * i)
        yield SECTION_LOW, word, data
    for address, item in enumerate(det.items):
        for part in range(geo.item_words):
            word = address * geo.item_words + part
            yield SECTION_ITEMS, word, (item >> (WORD_BITS * part)) & ((1 << WORD_BITS) - 1)


def make_image(geo, rng, count, garbage):
    key_mask = (1 << geo.key_bits) - 1
    keys = set()
    while len(keys) < count:
        keys.add(rng.getrandbits(32) & key_mask)
    keys = sorted(keys)
    det, placement = build(geo, keys, rng, garbage)
    for key, address in placement.items():
        det.items[address] = (rng.getrandbits(geo.item_w) & ~key_mask) | key
    # A few members whose stored key differs, so only the key compare misses
    decoys = rng.sample(keys, max(1, count // 20))
    for key in decoys:
        det.items[placement[key]] ^= 1 << rng.randrange(geo.key_bits)
    members = set(rng.sample(keys, min(count, PROBE_MEMBERS))) | set(decoys)
    probes = sorted(members)
    while len(probes) < 2 * len(members):
        key = rng.getrandbits(32) & key_mask
        if key not in placement:
            probes.append(key)
    if garbage:
        plant_traps(det, [k for k in probes if k not in placement], rng)
    rng.shuffle(probes)
    return det, probes


def walk(det, key, strict):
    """Low node a key reaches, following next fields past empty bins unless strict."""
    geo = det.geo
    node = 0
    for level in range(geo.levels):
        bin_w = geo.bin_w(level)
        index = node * (1 << bin_w) + (tribica_hash(key, det.seeds[level]) >> (32 - bin_w))
        if strict and not det.level_data[level][index]:
            return None
        node = node * 4 + det.level_next[level][index]
    return node


def plant_traps(det, outsiders, rng):
    """Stores some non-member keys where only the data or valid bit stops them.

    A key stopped by an empty bin gets a valid slot with its tag and item in
    the node that the next fields lead to. A key that reaches a low node gets
    an invalid slot with its tag and item there. Either lookup must miss.
    """
    geo = det.geo
    slots = 1 << geo.low_bits
    key_mask = (1 << geo.key_bits) - 1
    used = set()
    for key in outsiders:
        strict_node = walk(det, key, True)
        node = walk(det, key, False)
        tag = tribica_hash(key, det.seeds[geo.levels]) >> (32 - TAG_W)
        base = node * slots
        node_slots = range(base, base + slots)
        if any(det.low_valid[a] and det.low_tag[a] == tag for a in node_slots):
            continue
        free = [a for a in node_slots if not det.low_valid[a] and a not in used]
        if not free:
            continue
        address = rng.choice(free)
        used.add(address)
        det.low_valid[address] = 1 if strict_node is None else 0
        det.low_tag[address] = tag
        det.items[address] = (rng.getrandbits(geo.item_w) & ~key_mask) | key
        det.traps += 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--addr-w", type=int, required=True)
    parser.add_argument("--key-bits", type=int, default=32)
    parser.add_argument("--item-w", type=int, required=True)
    parser.add_argument("--keys", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    geo = Geometry(args.addr_w, args.key_bits, args.item_w)
    rng = random.Random(args.seed)
    options = " ".join(f"--{name.replace('_', '-')} {value}" for name, value in vars(args).items())
    header = f"# written by dv/unit/tribica/gen_tribica.py {options}\n"
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    summary = []
    for image in range(3):
        det, probes = make_image(geo, rng, args.keys, garbage=(image != 1))
        with open(f"{out}_image{image}.writes", "w") as f:
            f.write(header)
            for section, word, data in image_words(det):
                if data != 0:
                    f.write(f"{section:x} {word:x} {data:032x}\n")
        with open(f"{out}_image{image}.lookups", "w") as f:
            f.write(header)
            hits = 0
            for key in probes:
                address = lookup(det, key)
                hit = address is not None
                hits += hit
                item = det.items[address] if hit else 0
                f.write(f"{key:x} {int(hit)} {(address or 0):x} {item:x}\n")
        with open(f"{out}_image{image}.seeds", "w") as f:
            f.write(header)
            for seed in det.seeds:
                f.write(f"{seed:08x}\n")
        summary.append(f"image {image}: {len(probes)} lookups, {hits} hits, {det.reseeds} reseeds, {det.traps} traps")
    print("\n".join(summary))


if __name__ == "__main__":
    main()
