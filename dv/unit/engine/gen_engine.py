#!/usr/bin/env python3
"""Writes the scan engine smoke test inputs and expected results.

Two images are built, one for each epoch, from the same patterns under other
signature IDs and rules, and each packet names the epoch it is taken in, so
results show which tables every lookup used. Tables come from the reference
compiler and image writer (make pnr geometry unless told otherwise).
Expected events come from a plain byte search over each scanned stream, and
expected carry-outs from the reference model's carry rules, which find chain
states by trying chunk suffixes against the compiler's state list. Neither
looks at the hash structure or at the RTL.
"""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "ref"))

from mgd_ref import config, compiler, image, matcher  # noqa: E402

SIGNATURE_FILES = ("nested", "dr02", "periodic_fit", "overlap", "prefixes", "short")
IMAGE_GENS = (0x2A5, 0x2A6)
CELLS = config.BANKS * config.BANK_CELLS
MASK32 = 0xFFFFFFFF
CANDIDATE_BYTES = 160


def load_patterns():
    patterns = []
    for name in SIGNATURE_FILES:
        path = ROOT / "dv" / "tests" / "cases" / "signatures" / f"{name}.sigs"
        sigs, _ = compiler.read_signature_file(path)
        for sig in sigs:
            if sig.pattern not in patterns:
                patterns.append(sig.pattern)
    return patterns


def make_signatures(rng, patterns, first_id):
    signatures = []
    for index, pattern in enumerate(patterns):
        sig_id = first_id + index
        rule = compiler.Rule(prio=rng.randrange(256), action=rng.randrange(4),
                             port_groups=rng.randrange(1 << 16), stat_group=rng.randrange(32),
                             protocols=rng.randrange(1, 4))
        signatures.append(compiler.Signature(sig_id, pattern, rule))
    return signatures


def brute_force(signatures, history, payload):
    """(step, kind, sig, end offset, rule) of every occurrence in the flow's bytes that
    ends inside this payload. The history holds the flow's bytes since its chain of
    accepted carries began, so occurrences that start in earlier packets count."""
    stream = history + payload
    events = []
    for sig in signatures:
        length = len(sig.pattern)
        back = length % 4 or 4
        kind = compiler.signature_kind(length)
        for start in range(max(0, len(history) - length + 1), len(stream) - length + 1):
            if stream[start:start + length] == sig.pattern:
                end = start + length - len(history)
                events.append((end - back, kind, sig.sig_id, end, compiler.rule_bits(sig)))
    events.sort()
    return events


def lane_words(state, chunk):
    """Fields of lane_carry_t in the order the testbench reads them; None is the root or no chunk."""
    return (int(state is not None), state or 0, int(chunk is not None), chunk or 0)


def payload_for(rng, signatures, length):
    style = rng.choice(matcher.PAYLOAD_STYLES + ("signatures",))
    if style == "candidate":
        # a run of one byte fires about twenty signatures at every position
        length = min(length, CANDIDATE_BYTES)
    return matcher.make_payload(rng, signatures, length, style)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, default=Path(__file__).resolve().parent / "data")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--flows", type=int, default=8)
    parser.add_argument("--packets", type=int, default=6)
    parser.add_argument("--geometry", choices=("pnr", "full"), default="pnr")
    args = parser.parse_args()
    geometry = config.by_name(args.geometry)
    rng = random.Random(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    header = f"# written by dv/unit/engine/gen_engine.py --seed {args.seed}\n"

    # Epoch 1 holds the patterns in another order under other IDs
    patterns = load_patterns()
    reordered = patterns[:]
    rng.shuffle(reordered)
    epoch_signatures = [make_signatures(rng, patterns, 0), make_signatures(rng, reordered, 100)]
    epoch_tables = [compiler.compile_tables(sigs, (), geometry, seed=args.seed + e).index()
                    for e, sigs in enumerate(epoch_signatures)]

    with open(args.out / "tables.hex", "w") as handle:
        handle.write(header)
        for epoch, tables in enumerate(epoch_tables):
            for table_id, section, word, data in image.table_writes(image.write_image(tables),
                                                                    geometry):
                if data:
                    handle.write(f"{epoch:x} {table_id:x} {section:x} {word:x} {data:032x}\n")

    with open(args.out / "seeds.hex", "w") as handle:
        handle.write(header)
        for tables in epoch_tables:
            for detector_seeds in tables.seeds:
                padded = list(detector_seeds) + [0] * (config.SEED_SLOTS - len(detector_seeds))
                handle.write(" ".join(f"{s:08x}" for s in padded) + "\n")

    # Packets of several flows, interleaved
    flows = []
    for _ in range(args.flows):
        seq = rng.choice([rng.getrandbits(32), MASK32 - rng.randrange(40)])
        flows.append({"seq": seq, "carry": None, "history": b"", "left": args.packets})
    lengths = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 13, 17, 31, 64, 100, 250, 600, 1000]

    free_cells = list(range(CELLS))
    rng.shuffle(free_cells)
    jobs, cells, expect_events, expect_carry = [], [], [], []
    total = args.flows * args.packets
    while any(f["left"] for f in flows):
        flow = rng.choice([f for f in flows if f["left"]])
        flow["left"] -= 1

        # Epoch 0, then 1, then 0 again: two switches with packets in flight
        epoch = (3 * len(jobs) // total) % 2
        signatures = epoch_signatures[epoch]
        tables = epoch_tables[epoch]
        image_gen = IMAGE_GENS[epoch]

        length = rng.choice(lengths) if rng.random() < 0.7 else rng.randrange(0, 400)
        payload = payload_for(rng, signatures, length)
        length = len(payload)
        offset = rng.randrange(42, 250)
        frame = bytes(rng.randrange(256) for _ in range(offset)) + payload
        frame += bytes(rng.randrange(256) for _ in range(rng.randrange(0, 20)))
        frame = frame.ljust(60, b"\0")

        # Carry-in: in order, refused by sequence, refused by image, or none
        carry_in = flow["carry"]
        seq = flow["seq"]
        roll = rng.random()
        offered = carry_in
        image_gen_in = None if carry_in is None else carry_in.image_gen
        if carry_in is not None and roll < 0.1:
            seq = (seq + rng.randrange(1, 9)) & MASK32
        elif carry_in is not None and roll < 0.2:
            image_gen_in = image_gen ^ 4
        elif roll < 0.25:
            offered = None
        if offered is not None:
            offered = matcher.Carry(offered.data, offered.lanes, offered.next_seq, image_gen_in)
        result = matcher.scan_packet(tables, payload, seq, offered, image_gen, signatures)
        history = flow["history"] if result.accepted else b""
        events = brute_force(signatures, history, payload)
        carry_out_en = 1 if rng.random() < 0.9 else 0
        flow["seq"] = (seq + length) & MASK32
        if carry_out_en:
            flow["carry"] = result.carry_out
            flow["history"] = history + payload

        # Cells of the frame, linked in a random order
        count = (len(frame) + 63) // 64
        chain = [free_cells.pop() for _ in range(count)]
        for index, cell in enumerate(chain):
            data = frame[64 * index:64 * index + 64].ljust(64, b"\0")
            following = chain[index + 1] if index + 1 < count else rng.randrange(CELLS)
            cells.append((cell, following, int.from_bytes(data, "little")))

        lanes_in = []
        if offered is not None:
            for state, chunk in offered.lanes:
                lanes_in.append(lane_words(state, chunk))
            carry_word = (1, offered.image_gen, offered.next_seq, len(offered.data),
                          int.from_bytes(offered.data, "little"))
        else:
            lanes_in = [lane_words(None, None)] * 4
            carry_word = (0, 0, 0, 0, 0)
        job = [chain[0], len(jobs) & 0xFF, offset, length, rng.randrange(1, 4),
               rng.randrange(1 << 16), rng.randrange(1 << 16), seq, carry_out_en]
        job += list(carry_word)
        for lane in lanes_in:
            job += list(lane)
        job.append(epoch)
        jobs.append(job)

        expect_events.append(events)
        out = result.carry_out
        lanes_out = [lane_words(s, c) for s, c in out.lanes]
        expect_carry.append((carry_out_en, result.mismatch, out.next_seq, len(out.data),
                             int.from_bytes(out.data, "little"), lanes_out, out.image_gen))

    with open(args.out / "cells.hex", "w") as handle:
        handle.write(header)
        for cell, following, data in cells:
            handle.write(f"{cell:x} {following:x} {data:0128x}\n")

    with open(args.out / "jobs.hex", "w") as handle:
        handle.write(header)
        handle.write(f"{len(jobs):x}\n")
        for job in jobs:
            handle.write(" ".join(f"{v:x}" for v in job) + "\n")

    with open(args.out / "expect.hex", "w") as handle:
        handle.write(header)
        for events, carry in zip(expect_events, expect_carry):
            enable, mismatch, next_seq, count, data, lanes, gen = carry
            handle.write(f"{len(events):x} {enable:x} {int(mismatch):x} {next_seq:x} {count:x} "
                         f"{data:x} {gen:x} "
                         + " ".join(" ".join(f"{w:x}" for w in lane) for lane in lanes) + "\n")
            for _, _, sig, end, _ in events:
                handle.write(f"{sig:x} {end:x}\n")

    with open(args.out / "rules.hex", "w") as handle:
        handle.write(header)
        handle.write(" ".join(f"{gen:x}" for gen in IMAGE_GENS) + "\n")
        for epoch, signatures in enumerate(epoch_signatures):
            handle.write(f"{len(signatures):x}\n")
            for sig in signatures:
                handle.write(f"{epoch:x} {sig.sig_id:x} {compiler.rule_bits(sig):x}\n")

    total = sum(len(e) for e in expect_events)
    print(f"{len(patterns)} signatures in each epoch, {len(jobs)} packets, {total} events")


if __name__ == "__main__":
    main()
