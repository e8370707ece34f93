"""Table compiler: signatures and port ranges to every detector, chain state and rule."""

import random
from dataclasses import dataclass, field

from . import config, tribica
from .config import CHUNK, PAIR, SHORT2, SHORT3, SUFFIX1, SUFFIX2, SUFFIX3
from .tribica import CapacityError

MAX_SIGNATURE_BYTES = 128
WINDOW_LIMIT = (1 << config.PKT_LEN_W) - 1
EXACT_SEARCH_RUNS = 24
BACKGROUND = ("background",)
NOTHING = ("nothing",)


@dataclass(frozen=True)
class Rule:
    offset: int = 0
    depth: int = 0
    protocols: int = config.PROTO_TCP | config.PROTO_UDP
    port_groups: int = 0
    prio: int = 0
    action: int = config.ACTION_ALERT
    stat_group: int = 0

    def window(self, length):
        """(end_min, end_max) as stored, both zero for an open window."""
        if self.offset == 0 and self.depth == 0:
            return 0, 0
        return self.offset + length, self.offset + self.depth


@dataclass(frozen=True)
class Signature:
    sig_id: int
    pattern: bytes
    rule: Rule = Rule()


@dataclass(frozen=True)
class PortRange:
    group: int
    lo: int
    hi: int
    valid: int = 1


def rule_bits(signature):
    rule = signature.rule
    end_min, end_max = rule.window(len(signature.pattern))
    return (end_min | end_max << 14 | rule.protocols << 28 | rule.port_groups << 30
            | rule.prio << 46 | rule.action << 54 | rule.stat_group << 56)


@dataclass
class Tables:
    """Everything the image holds, as Python values, plus the compiler's own maps."""

    geometry: config.Geometry
    signatures: list
    port_ranges: list
    detectors: list
    items: list
    short1: list
    chunk_ids: dict = field(default_factory=dict)
    states: dict = field(default_factory=dict)
    state_chunks: dict = field(default_factory=dict)
    stats: dict = field(default_factory=dict)

    @property
    def seeds(self):
        return [detector.seeds for detector in self.detectors]

    def signature(self, sig_id):
        return self._by_id[sig_id]

    def index(self):
        self._by_id = {s.sig_id: s for s in self.signatures}
        return self


def signature_kind(length):
    """Detector kind in scan order (short 1 .. whole chunks)."""
    if length <= 3:
        return length - 1
    if length == 4:
        return 6
    return 7 if length % 4 == 0 else 2 + length % 4


def step_offset(length):
    """Distance from the step position to the end of an occurrence."""
    return length % 4 or 4


def check_input(signatures, port_ranges, geometry):
    if len(signatures) > geometry.signatures:
        raise CapacityError("signature count", f"{len(signatures)} > {geometry.signatures}")
    if len(port_ranges) > config.PORT_RANGES:
        raise CapacityError("port ranges", f"{len(port_ranges)} > {config.PORT_RANGES}")
    seen_ids, seen_patterns = set(), {}
    for signature in signatures:
        if not 0 <= signature.sig_id < geometry.signatures or signature.sig_id in seen_ids:
            raise CapacityError("signature ID", f"ID {signature.sig_id} out of range or repeated")
        seen_ids.add(signature.sig_id)
        length = len(signature.pattern)
        if not 1 <= length <= MAX_SIGNATURE_BYTES:
            raise CapacityError("signature length", f"ID {signature.sig_id} has {length} bytes")
        if signature.pattern in seen_patterns:
            raise CapacityError("duplicate signature",
                                f"IDs {seen_patterns[signature.pattern]} and {signature.sig_id}")
        seen_patterns[signature.pattern] = signature.sig_id
        rule = signature.rule
        end_min, end_max = rule.window(length)
        if max(end_min, end_max) > WINDOW_LIMIT:
            raise CapacityError("window", f"ID {signature.sig_id} ends past {WINDOW_LIMIT}")
        if (rule.protocols >> 2 or rule.port_groups >> config.PORT_GROUPS or rule.prio >> 8
                or rule.action >> 2 or rule.stat_group >> 5):
            raise CapacityError("rule field", f"ID {signature.sig_id}")
    for port_range in port_ranges:
        if port_range.group >> 4 or port_range.lo >> 16 or port_range.hi >> 16:
            raise CapacityError("port range field", str(port_range))


def chunks_of(pattern):
    return [pattern[4 * i:4 * i + 4] for i in range(len(pattern) // 4)]


def first_match(ranges, state, default, modulus):
    for lo, hi, target, relative in ranges:
        if lo <= state <= hi:
            return (state + target) % modulus if relative else target
    return default


# Exception ranges
#
# The points are the multi-chunk states that can precede the pair (they end in
# its first chunk) with their successors. We look for a short first-match list
# of ranges, each absolute (one target) or relative (state + delta). States
# between the points can never occur with this pair, so ranges may cover them.

def _runs(points, default, modulus):
    runs = []
    for state, successor in points:
        colors = {("absolute", successor), ("relative", (successor - state) % modulus)}
        if successor == default:
            colors.add(BACKGROUND)
        if runs and runs[-1][2] & colors:
            runs[-1][1] = state
            runs[-1][2] &= colors
        else:
            runs.append([state, state, colors])
    return runs


def _exact(runs):
    """Fewest ranges by dynamic programming over runs (painting with overlaps)."""
    memo = {}
    count = len(runs)

    def best(first, last, under):
        if first > last:
            return 0, ()
        if under is not BACKGROUND and not any(under in runs[i][2] for i in range(first, last + 1)):
            under = NOTHING
        key = (first, last, under)
        if key in memo:
            return memo[key]
        result = (count + 1, ())
        if under in runs[first][2]:
            result = best(first + 1, last, under)
        for color in runs[first][2]:
            if color is BACKGROUND:
                continue
            for end in range(first, last + 1):
                inner = best(first + 1, end, color)
                rest = best(end + 1, last, under)
                cost = 1 + inner[0] + rest[0]
                if cost < result[0]:
                    result = (cost, inner[1] + ((first, end, color),) + rest[1])
        memo[key] = result
        return result

    return list(best(0, count - 1, BACKGROUND)[1])


def _greedy(runs):
    """Largest pure range first; decided runs are transparent to later ranges."""
    remaining = list(range(len(runs)))
    strokes = []
    while any(BACKGROUND not in runs[i][2] for i in remaining):
        candidates = set()
        for i in remaining:
            candidates |= runs[i][2]
        candidates.discard(BACKGROUND)
        best = None
        for color in candidates:
            start, score = None, 0
            for position, i in enumerate(remaining + [None]):
                if i is not None and color in runs[i][2]:
                    if start is None:
                        start, score = position, 0
                    score += BACKGROUND not in runs[i][2]
                    continue
                if start is not None and (best is None or score > best[0]):
                    best = (score, start, position - 1, color)
                start = None
        _, start, end, color = best
        strokes.append((remaining[start], remaining[end], color))
        remaining = remaining[:start] + remaining[end + 1:]
    return strokes


def exception_ranges(points, default, modulus, nested):
    """First-match list of (lo, hi, target, relative) that maps every point right."""
    needed = [i for i, (_, successor) in enumerate(points) if successor != default]
    if not needed:
        return []
    points = points[needed[0]:needed[-1] + 1]
    runs = _runs(points, default, modulus)
    plans = [_greedy(runs)]
    if len(runs) <= EXACT_SEARCH_RUNS:
        plans.append(_exact(runs))
    candidates = [nested]
    for plan in plans:
        ranges = []
        for first, last, (kind, value) in plan:
            ranges.append((runs[first][0], runs[last][1], value, int(kind == "relative")))
        candidates.append(ranges)
    for ranges in sorted(candidates, key=len):
        if all(first_match(ranges, s, default, modulus) == v for s, v in points):
            return ranges
    raise AssertionError("no exception list reproduces the transitions")


def compile_tables(signatures, port_ranges=(), geometry=config.FULL, seed=1):
    """Build every table; raise CapacityError naming the first capacity the set exceeds."""
    return _compile(signatures, port_ranges, geometry, seed, census=None)


def census(signatures, geometry=config.FULL):
    """Every capacity the set exceeds, as (name, detail), and the table counts.

    No detector is built. Chunk and short IDs are numbered in sorted order, so
    the slot counts of pair entries can differ slightly from a real build."""
    found = []
    stats = _compile(signatures, (), geometry, 1, census=found).stats
    return found, stats


def _compile(signatures, port_ranges, geometry, seed, census):
    def exceeded(capacity, detail):
        if census is None:
            raise CapacityError(capacity, detail)
        census.append((capacity, detail))

    signatures = sorted(signatures, key=lambda s: s.sig_id)
    port_ranges = list(port_ranges)
    check_input(signatures, port_ranges, geometry)
    rng = random.Random(seed)
    chunk_w = geometry.chunk_w
    outputs = {s.sig_id: (s.sig_id, rule_bits(s)) for s in signatures}

    # Short strings and chunks
    short1 = [None] * 256
    short_keys = {SHORT2: {}, SHORT3: {}}
    chunk_first, chunk_output = {}, {}
    for signature in signatures:
        pattern = signature.pattern
        length = len(pattern)
        if length == 1:
            short1[pattern[0]] = outputs[signature.sig_id]
        elif length in (2, 3):
            short_keys[SHORT2 if length == 2 else SHORT3][pattern] = outputs[signature.sig_id]
        else:
            pieces = chunks_of(pattern)
            for piece in pieces:
                chunk_first.setdefault(piece, False)
            chunk_first[pieces[0]] = True
            if length == 4:
                chunk_output[pieces[0]] = outputs[signature.sig_id]
            suffix = pattern[4 * len(pieces):]
            if len(suffix) in (2, 3):
                short_keys[SHORT2 if len(suffix) == 2 else SHORT3].setdefault(suffix, None)

    detectors = [None] * 7
    items = [dict() for _ in range(7)]
    chunk_key = {piece: int.from_bytes(piece, "little") for piece in chunk_first}
    short_ids = {}
    if census is None:
        detectors[CHUNK] = tribica.build(chunk_key.values(), chunk_w, rng, "chunk")
        chunk_ids = {piece: detectors[CHUNK].address[key] for piece, key in chunk_key.items()}
        for kind, name in ((SHORT2, "short2"), (SHORT3, "short3")):
            keys = {text: int.from_bytes(text, "little") for text in short_keys[kind]}
            detectors[kind] = tribica.build(keys.values(), geometry.addr_w(kind), rng, name)
            for text, key in keys.items():
                short_ids[text] = detectors[kind].address[key]
    else:
        chunk_ids = {piece: index for index, piece in enumerate(sorted(chunk_key))}
        if len(chunk_ids) > 1 << chunk_w:
            exceeded("chunk detector size", f"{len(chunk_ids)} keys, {1 << chunk_w} items")
        for kind, name in ((SHORT2, "short2"), (SHORT3, "short3")):
            if len(short_keys[kind]) > 1 << geometry.addr_w(kind):
                exceeded(f"{name} detector size",
                         f"{len(short_keys[kind])} keys, {1 << geometry.addr_w(kind)} items")
            short_ids.update({text: index for index, text in enumerate(sorted(short_keys[kind]))})
    for piece, address in chunk_ids.items():
        items[CHUNK][address] = (chunk_key[piece], int(chunk_first[piece]), chunk_output.get(piece))
    for kind in (SHORT2, SHORT3):
        for text, output in short_keys[kind].items():
            items[kind][short_ids[text]] = (int.from_bytes(text, "little"), output)

    # Chain states as chunk-ID tuples
    states = set()
    for signature in signatures:
        ids = tuple(chunk_ids[p] for p in chunks_of(signature.pattern))
        for end in range(1, len(ids) + 1):
            states.add(ids[:end])
    multi = [s for s in states if len(s) > 1]
    if len(multi) > geometry.multi_states:
        exceeded("multi-chunk states", f"{len(multi)} > {geometry.multi_states}")
    # A census numbers states in a space wide enough for the set
    id_w = max(chunk_w, len(chunk_ids).bit_length(), len(multi).bit_length())
    multi_base = 1 << id_w
    root = (1 << (id_w + 1)) - 1
    modulus = 1 << (id_w + 1)

    parent = {}
    children = {(): []}
    for state in states:
        children.setdefault(state, [])
    for state in states:
        up = ()
        for start in range(1, len(state)):
            if state[start:] in states:
                up = state[start:]
                break
        parent[state] = up
        children[up].append(state)
    for node, kids in children.items():
        kids.sort(key=lambda s: tuple(reversed(s[:len(s) - len(node)])))

    number = {(): root}
    span = {}
    next_index = 0
    stack = [((), False)]
    while stack:
        node, done = stack.pop()
        if done:
            span[node] = (span[node], next_index - 1)
            continue
        span[node] = next_index
        if len(node) == 1:
            number[node] = node[0]
        elif len(node) > 1:
            number[node] = multi_base + next_index
            next_index += 1
        stack.append((node, True))
        for kid in reversed(children[node]):
            stack.append((kid, False))

    def subtree(state):
        first, last = span[state]
        return multi_base + first, multi_base + last

    # Pair entries: transitions and whole-chunk outputs
    extends = {}
    for state in multi:
        extends.setdefault((state[-2], state[-1]), set()).add(state[:-1])
    ends_in = {}
    for state in multi:
        ends_in.setdefault(state[-1], []).append(state)
    pair_outputs = {}
    for signature in signatures:
        ids = tuple(chunk_ids[p] for p in chunks_of(signature.pattern))
        if len(signature.pattern) % 4 == 0 and len(ids) >= 2:
            lo, hi = subtree(ids)
            pair_outputs.setdefault((ids[-2], ids[-1]), []).append(
                (lo, hi) + outputs[signature.sig_id])

    pair_entries = {}
    largest = 0
    over = 0
    for pair in sorted(set(extends) | set(pair_outputs)):
        previous, current = pair
        grown = extends.get(pair, set())
        one = number[(current,)] if (current,) in states else root
        default = number[(previous, current)] if (previous,) in grown else one
        points = []
        for state in ends_in.get(previous, []):
            ancestor = state
            while ancestor and ancestor not in grown:
                ancestor = parent[ancestor]
            successor = number[ancestor + (current,)] if ancestor else one
            points.append((number[state], successor))
        points.sort()
        nested = sorted(((subtree(q) + (number[q + (current,)], 0)) for q in grown if len(q) > 1),
                        key=lambda r: r[1] - r[0])
        exceptions = exception_ranges(points, default, modulus, nested)
        out = sorted(pair_outputs.get(pair, []), key=lambda o: o[2])
        slots = [("exception",) + e for e in exceptions] + [("output",) + o for o in out]
        largest = max(largest, len(slots))
        if len(slots) > geometry.pair_slots:
            over += 1
            if census is None or over == 1:
                exceeded("pair slots", f"pair of chunk IDs {pair} needs {len(slots)} "
                         f"({len(exceptions)} exceptions, {len(out)} outputs)")
        pair_entries[previous | current << chunk_w] = (default, slots)
    if len(pair_entries) > 1 << geometry.pair_w:
        exceeded("pair detector size", f"{len(pair_entries)} keys, {1 << geometry.pair_w} items")
    if census is None:
        detectors[PAIR] = tribica.build(pair_entries.keys(), geometry.pair_w, rng, "pair")
        for key, (default, slots) in pair_entries.items():
            items[PAIR][detectors[PAIR].address[key]] = (key, default, slots)

    # Suffix entries
    suffix_entries = {SUFFIX1: {}, SUFFIX2: {}, SUFFIX3: {}}
    for signature in signatures:
        length = len(signature.pattern)
        if length < 5 or length % 4 == 0:
            continue
        ids = tuple(chunk_ids[p] for p in chunks_of(signature.pattern))
        suffix = signature.pattern[4 * len(ids):]
        short = suffix[0] if len(suffix) == 1 else short_ids[suffix]
        lo, hi = (0, root - 1) if len(ids) == 1 else subtree(ids)
        suffix_entries[SUFFIX1 + len(suffix) - 1].setdefault(ids[-1] | short << chunk_w, []).append(
            (lo, hi) + outputs[signature.sig_id])
    largest_suffix = 0
    for kind in (SUFFIX1, SUFFIX2, SUFFIX3):
        entries = suffix_entries[kind]
        name = config.DETECTOR_NAMES[kind]
        for key, slots in entries.items():
            slots.sort(key=lambda s: s[2])
            largest_suffix = max(largest_suffix, len(slots))
            if len(slots) > geometry.suffix_slots:
                exceeded("suffix slots", f"{name} key {key:#x} needs {len(slots)}")
                if census is not None:
                    break
        if len(entries) > 1 << geometry.addr_w(kind):
            exceeded(f"{name} detector size", f"{len(entries)} keys, {1 << geometry.addr_w(kind)} items")
        if census is None:
            detectors[kind] = tribica.build(entries.keys(), geometry.addr_w(kind), rng, name)
            for key, slots in entries.items():
                items[kind][detectors[kind].address[key]] = (key, slots)

    tables = Tables(geometry, signatures, port_ranges, detectors, items, short1)
    tables.chunk_ids = chunk_ids
    tables.states = {tuple(s): number[s] for s in states}
    tables.state_chunks = {number[s]: s for s in states}
    tables.stats = {
        "signatures": len(signatures),
        "chunks": len(chunk_ids),
        "short2": len(short_keys[SHORT2]),
        "short3": len(short_keys[SHORT3]),
        "multi_states": len(multi),
        "pairs": len(pair_entries),
        "largest_pair": largest,
        "pairs_over_slots": over,
        "suffix1": len(suffix_entries[SUFFIX1]),
        "suffix2": len(suffix_entries[SUFFIX2]),
        "suffix3": len(suffix_entries[SUFFIX3]),
        "largest_suffix": largest_suffix,
        "reseeds": sum(d.reseeds for d in detectors if d is not None),
    }
    return tables.index()


# Signature files
#
# One signature a line: "<id> <hex bytes> [field=value ...]", with fields
# offset, depth, proto (tcp, udp, any), groups, prio, action (pass, alert,
# drop, drop-flow) and stat. A line "port <group> <lo> <hi>" adds a port
# range. Text after "#" is a comment. A signature without fields gets an open
# window, both protocols, any port, priority 0 and action alert.

PROTOCOL_NAMES = {"tcp": config.PROTO_TCP, "udp": config.PROTO_UDP,
                  "any": config.PROTO_TCP | config.PROTO_UDP}


def parse_signature_text(text):
    signatures, port_ranges = [], []
    for number, line in enumerate(text.splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        try:
            if words[0] == "port":
                group, lo, hi = (int(w, 0) for w in words[1:4])
                port_ranges.append(PortRange(group, lo, hi))
                continue
            fields = {}
            for word in words[2:]:
                name, value = word.split("=", 1)
                if name == "proto":
                    fields["protocols"] = PROTOCOL_NAMES[value]
                elif name == "action":
                    fields["action"] = config.ACTION_NAMES[value]
                elif name == "groups":
                    fields["port_groups"] = int(value, 0)
                elif name == "stat":
                    fields["stat_group"] = int(value, 0)
                elif name in ("offset", "depth", "prio"):
                    fields[name] = int(value, 0)
                else:
                    raise KeyError(name)
            signatures.append(Signature(int(words[0], 0), bytes.fromhex(words[1]), Rule(**fields)))
        except (KeyError, ValueError, IndexError) as error:
            raise ValueError(f"line {number}: cannot read {line!r} ({error})") from error
    return signatures, port_ranges


def read_signature_file(path):
    with open(path, encoding="ascii") as handle:
        return parse_signature_text(handle.read())


def format_signature(signature):
    rule = signature.rule
    words = [str(signature.sig_id), signature.pattern.hex()]
    default = Rule()
    if (rule.offset, rule.depth) != (0, 0):
        words += [f"offset={rule.offset}", f"depth={rule.depth}"]
    if rule.protocols != default.protocols:
        words.append("proto=" + {v: k for k, v in PROTOCOL_NAMES.items()}[rule.protocols])
    if rule.port_groups:
        words.append(f"groups={rule.port_groups:#x}")
    if rule.prio:
        words.append(f"prio={rule.prio}")
    if rule.action != default.action:
        words.append("action=" + {v: k for k, v in config.ACTION_NAMES.items()}[rule.action])
    if rule.stat_group:
        words.append(f"stat={rule.stat_group}")
    return " ".join(words)
