#!/usr/bin/env python3
"""Writes the chain step test inputs into dv/unit/engine/data/chain_step_*.hex.

Each epoch gets its own signature set, as chunk sequences. The tables that
drive the step (continuation rows, and the ranges and default of each step)
are built here the way the architecture describes them. The expected state
after every step does not use those tables: it is the longest suffix of the
lane's chunks so far that is a chunk prefix of some signature, found by
trying every suffix.
"""

import argparse
import random
from pathlib import Path

STATES = 32768
STATE_W = 18
RANGES = 16
MAX_DEPTH = 32
ROW_W = STATE_W + 32 + 1
STEP_W = 1024
OUT = Path(__file__).resolve().parent / "data"


def chunk_of(text):
    data = text.encode() if isinstance(text, str) else bytes(text)
    assert len(data) == 4
    return int.from_bytes(data, "big")


def word(text):
    data = text.encode()
    return [chunk_of(data[i:i + 4]) for i in range(0, len(data) - len(data) % 4, 4)]


def signature_sets(rng):
    pool = [rng.getrandbits(32) for _ in range(40)]
    first = []
    # Unrelated 20-byte signatures, no shared chunks
    for _ in range(24):
        first.append([rng.getrandbits(32) for _ in range(5)])
    # Nine 12-byte signatures that share their last 8 bytes
    for i in range(9):
        first.append([chunk_of(f"pre{i}")] + word("user.php"))
    # 17 parents of .php, each with ?id= and ?op=
    for i in range(17):
        parent = [chunk_of(f"/p{i:02d}")] + word(".php")
        first.append(parent + word("?id="))
        first.append(parent + word("?op="))
    # EVIL nested in longer signatures, and periodic ones
    first.append(word("EVIL"))
    first.append(word("EVILCODE"))
    for i in range(6):
        first.append([pool[i], pool[i + 1]] + word("EVIL") + [pool[i + 2]])
    first.append(word("abcd" * 6))
    first.append(word("abcdabcdxyzw"))
    first.append(word("abcdabcdabcdQQQQ"))
    first.append(word("\x90\x90\x90\x90" * 9))
    # Random signatures over a small chunk pool, so that they share chunks
    for _ in range(60):
        first.append([rng.choice(pool[:12]) for _ in range(rng.randint(1, 8))])

    second = []
    for _ in range(40):
        second.append([rng.choice(pool[8:20]) for _ in range(rng.randint(1, 12))])
    second.append(word("abcd" * 32))
    second.append(word("EVIL") * 3)
    for _ in range(10):
        second.append([rng.getrandbits(32) for _ in range(32)])
    return (first, pool), (second, pool)


class Automaton:
    def __init__(self, signatures, rng):
        self.children = [{}]
        self.depth = [0]
        self.last = [None]
        for signature in signatures:
            assert 1 <= len(signature) <= MAX_DEPTH
            node = 0
            for chunk in signature:
                if chunk not in self.children[node]:
                    self.children.append({})
                    self.depth.append(self.depth[node] + 1)
                    self.last.append(chunk)
                    self.children[node][chunk] = len(self.children) - 1
                node = self.children[node][chunk]
        self.prefixes = {}
        self._paths(0, ())
        self._failure()
        self._number()
        self._tables(rng)

    def _paths(self, node, path):
        self.prefixes[path] = node
        for chunk, child in self.children[node].items():
            self._paths(child, path + (chunk,))

    def _failure(self):
        nodes = len(self.children)
        self.fail = [0] * nodes
        order = [0]
        for node in order:
            for chunk, child in self.children[node].items():
                order.append(child)
                if node != 0:
                    back = self.fail[node]
                    while back and chunk not in self.children[back]:
                        back = self.fail[back]
                    self.fail[child] = self.children[back].get(chunk, 0)

    def _number(self):
        # Depth-first order of the failure tree, so every subtree is a range.
        # The root has no number.
        below = [[] for _ in self.children]
        for node in range(1, len(self.children)):
            below[self.fail[node]].append(node)
        self.number = [0] * len(self.children)
        self.span = [0] * len(self.children)
        stack = [(0, False)]
        count = -1
        while stack:
            node, done = stack.pop()
            if done:
                self.span[node] = count - 1
                continue
            self.number[node] = count
            count += 1
            stack.append((node, True))
            for child in reversed(below[node]):
                stack.append((child, False))
        assert count <= STATES

    def _goto(self, node, chunk):
        while node and chunk not in self.children[node]:
            node = self.fail[node]
        return self.children[node].get(chunk, 0)

    def _default(self, previous, chunk):
        first = self.children[0].get(previous)
        if first is not None and chunk in self.children[first]:
            return self.children[first][chunk]
        return self.children[0].get(chunk, 0)

    def _deepest(self, node, chunk):
        while node and chunk not in self.children[node]:
            node = self.fail[node]
        return node

    def _tables(self, rng):
        # The continuation row of a state with several children holds the
        # one whose pair key has the most other demand, to spread ranges.
        demand = {}
        for node in range(1, len(self.children)):
            for chunk in self.children[node]:
                key = (self.last[node], chunk)
                demand[key] = demand.get(key, 0) + 1
        self.row = {}
        for node in range(1, len(self.children)):
            if self.children[node]:
                chunk = max(sorted(self.children[node]), key=lambda c: demand[(self.last[node], c)])
                demand[(self.last[node], chunk)] -= 1
                self.row[node] = chunk

        # A state needs a range where neither its row nor the default gives
        # its successor. The range is the failure subtree of the deepest
        # state on its failure chain that has the chunk as a child.
        needed = {}
        for node in range(1, len(self.children)):
            chunks = set()
            back = node
            while back:
                chunks.update(self.children[back])
                back = self.fail[back]
            for chunk in chunks:
                target = self._goto(node, chunk)
                if self.row.get(node) == chunk or target == self._default(self.last[node], chunk):
                    continue
                source = self._deepest(node, chunk)
                assert source != 0
                needed.setdefault((self.last[node], chunk), set()).add(source)
        self.ranges = {}
        for key, sources in needed.items():
            items = [(self.depth[source], self.number[source], self.span[source],
                      self.number[self.children[source][key[1]]]) for source in sources]
            items.sort(key=lambda item: (-item[0], item[1]))
            assert len(items) <= RANGES, f"key {key} needs {len(items)} ranges"
            self.ranges[key] = items

    def rows(self):
        table = [0] * STATES
        for node, chunk in self.row.items():
            child = self.children[node][chunk]
            table[self.number[node]] = (self.number[child] << 33) | (chunk << 1) | 1
        return table

    def step_inputs(self, previous, chunk):
        if previous is None:
            return [], self.encode(self.children[0].get(chunk, 0))
        ranges = [(lo, hi, target) for _, lo, hi, target in self.ranges.get((previous, chunk), [])]
        return ranges, self.encode(self._default(previous, chunk))

    def encode(self, node):
        return (0, 0) if node == 0 else (1, self.number[node])

    def state_of(self, history):
        # Longest suffix of the history that is a chunk prefix
        for start in range(max(0, len(history) - MAX_DEPTH), len(history) + 1):
            node = self.prefixes.get(tuple(history[start:]))
            if node is not None:
                return self.encode(node)
        raise AssertionError("the empty suffix is the root")


def stream(rng, signatures, pool, length):
    chunks = []
    while len(chunks) < length:
        pick = rng.random()
        if pick < 0.5:
            chunks += rng.choice(signatures)
        elif pick < 0.8:
            chunks.append(rng.choice(pool))
        else:
            chunks.append(rng.getrandbits(32))
    return chunks[:length]


def pack_step(first, epoch, take, preload, chunk, ranges, default, old, new, gap):
    fields = [
        (gap, 4), (first, 1), (epoch, 1), (take, 1), (preload[0], 1), (preload[1], STATE_W), (chunk, 32),
        (sum(1 << r for r in range(len(ranges))), RANGES),
    ]
    padded = ranges + [(0, 0, 0)] * (RANGES - len(ranges))
    for lo, hi, target in reversed(padded):
        fields += [(lo, STATE_W), (hi, STATE_W), (target, STATE_W)]
    for valid, number in (default, old, new):
        fields += [(valid, 1), (number, STATE_W)]
    value = 0
    width = 0
    for field, bits in fields:
        assert 0 <= field < (1 << bits)
        value = (value << bits) | field
        width += bits
    assert width <= STEP_W
    return value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--packets", type=int, default=250)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    automata = []
    pools = []
    for signatures, pool in signature_sets(rng):
        automata.append(Automaton(signatures, rng))
        pools.append((signatures, pool))

    steps = []
    histories = {}
    for packet in range(args.packets):
        epoch = 0 if packet < args.packets // 2 else rng.randint(0, 1)
        automaton = automata[epoch]
        signatures, pool = pools[epoch]
        flow = rng.randrange(8)
        # A flow keeps its history while it stays in one epoch, else it starts over
        history = histories.get((flow, epoch), []) if rng.random() < 0.7 else []
        if rng.random() < 0.1:
            history = []
        preload = automaton.state_of(history)
        chunks = stream(rng, signatures, pool, rng.choice([0, 1, 1, 2, 3, 8, 20, 40, 70]))
        takes = [1] * len(chunks)
        if not chunks:
            chunks = [rng.getrandbits(32)]
            takes = [0]
        for index, (chunk, take) in enumerate(zip(chunks, takes)):
            previous = history[-1] if history else None
            ranges, default = automaton.step_inputs(previous, chunk)
            old = automaton.state_of(history)
            if take:
                history = history + [chunk]
            new = automaton.state_of(history)
            gap = rng.choice([0] * 6 + [1, 2, 5])
            if rng.random() < 0.05:
                take_here = 0
                history = history[:-1] if take else history
                new = old
            else:
                take_here = take
            steps.append(pack_step(int(index == 0), epoch, take_here, preload, chunk, ranges, default,
                                   old, new, gap))
        histories[(flow, epoch)] = history[-MAX_DEPTH:]

    OUT.mkdir(exist_ok=True)
    note = "// Generated by dv/unit/engine/gen_chain_step.py\n"
    with open(OUT / "chain_step_rows.hex", "w") as out:
        out.write(note)
        for epoch, automaton in enumerate(automata):
            for address, row in enumerate(automaton.rows()):
                if row:
                    out.write(f"@{epoch * STATES + address:x} {row:013x}\n")
    with open(OUT / "chain_step_steps.hex", "w") as out:
        out.write(note)
        for step in steps:
            out.write(f"{step:0{STEP_W // 4}x}\n")
    with open(OUT / "chain_step_count.hex", "w") as out:
        out.write(note)
        out.write(f"{len(steps):08x}\n")
    ranges = sum(len(items) for automaton in automata for items in automaton.ranges.values())
    print(f"{len(steps)} steps, states {[len(a.children) for a in automata]}, ranges {ranges}")


if __name__ == "__main__":
    main()
