"""Table compiler: signatures and port ranges to every detector, chain state and list.

Python API, used by the reference model and the unit test generators:

- ``compile_tables(signatures, port_ranges, geometry, seed)`` returns a ``Tables``
  or raises ``CapacityError`` whose message starts with the limit's name
  (see the interface specification, "Limits") and names the key or state.
- ``census(signatures, geometry)`` lists every limit a set exceeds without
  building the detectors, with the table counts.
- ``read_signature_file(path)`` and ``parse_signature_text(text)`` read the
  signature format described above ``parse_signature_text``.
- ``signature_kind(length)`` and ``step_offset(length)`` give the scan order.

A ``Tables`` holds the hashed detectors (``detectors``, ``items``, indexed by
the table IDs of ``config``), the plain tables (``short1``, ``continuation``,
``ranges``, ``lists``) and the compiler's own maps: ``chunk_ids`` (chunk bytes
to chunk ID), ``short_ids`` (2 or 3 bytes to short ID), ``states`` (tuple of
chunk bytes to state number) and ``state_chunks`` (the reverse).
"""

import random
from dataclasses import dataclass, field

from . import config, tribica
from .config import (CHUNK, OUTPUT, PAIR, SHORT2, SHORT3, SUFFIX1, SUFFIX2, SUFFIX3,
                     RANGES_PER_KEY, STATE_LIST_MAX, SUFFIX_LIST_MAX)
from .tribica import CapacityError

MAX_SIGNATURE_BYTES = 128
WINDOW_LIMIT = (1 << config.PKT_LEN_W) - 1
SUFFIX_DETECTORS = (SUFFIX1, SUFFIX2, SUFFIX3)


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
    detectors: list = field(default_factory=lambda: [None] * 8)
    items: list = field(default_factory=lambda: [dict() for _ in range(8)])
    short1: list = field(default_factory=lambda: [None] * 256)
    continuation: dict = field(default_factory=dict)
    ranges: list = field(default_factory=list)
    lists: dict = field(default_factory=dict)
    chunk_ids: dict = field(default_factory=dict)
    short_ids: dict = field(default_factory=dict)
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
    """Detector kind in scan order: short 1 to 3, suffix 1 to 3, whole chunks."""
    if length <= 3:
        return length - 1
    if length % 4 == 0:
        return config.KIND_STATE
    return 2 + length % 4


def step_offset(length):
    """Distance from the step position to the end of an occurrence."""
    return length % 4 or 4


def chunks_of(pattern):
    return tuple(pattern[4 * i:4 * i + 4] for i in range(len(pattern) // 4))


def chunk_key(piece):
    return int.from_bytes(piece, "little")


def state_name(chunks, number=None):
    text = " ".join(piece.hex() for piece in chunks)
    return f"state {number} ({text})" if number is not None else f"state ({text})"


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


class Automaton:
    """Aho-Corasick automaton over 4-byte chunks, numbered in failure-tree preorder.

    Nodes are list indices with node 0 the root. ``number[n]`` is the state
    number of node ``n`` and ``size[n]`` the size of its failure subtree, so
    every state that ends in node ``n`` is numbered in
    ``[number[n], number[n] + size[n] - 1]``."""

    def __init__(self, sequences):
        self.children = [{}]
        self.chunk = [None]
        self.parent = [0]
        self.depth = [0]
        self.ends = {}
        for sequence in sequences:
            node = 0
            for piece in sequence:
                child = self.children[node].get(piece)
                if child is None:
                    child = len(self.children)
                    self.children[node][piece] = child
                    self.children.append({})
                    self.chunk.append(piece)
                    self.parent.append(node)
                    self.depth.append(self.depth[node] + 1)
                node = child
            self.ends[sequence] = node
        self._fail_links()
        self._number()

    def _fail_links(self):
        count = len(self.children)
        self.fail = [0] * count
        self.order = [0]
        position = 0
        while position < len(self.order):
            node = self.order[position]
            position += 1
            for piece, child in self.children[node].items():
                self.order.append(child)
                if node == 0:
                    continue
                back = self.fail[node]
                while back and piece not in self.children[back]:
                    back = self.fail[back]
                self.fail[child] = self.children[back].get(piece, 0)

    def _number(self):
        count = len(self.children)
        below = [[] for _ in range(count)]
        for node in self.order[1:]:
            below[self.fail[node]].append(node)
        self.number = [None] * count
        self.size = [1] * count
        self.node_of = [0] * (count - 1)
        next_number = 0
        stack = list(reversed(below[0]))
        while stack:
            node = stack.pop()
            self.number[node] = next_number
            self.node_of[next_number] = node
            next_number += 1
            stack.extend(reversed(below[node]))
        for number in range(count - 2, -1, -1):
            node = self.node_of[number]
            if self.fail[node]:
                self.size[self.fail[node]] += self.size[node]

    @property
    def state_count(self):
        return len(self.children) - 1

    def chunks(self, node):
        pieces = []
        while node:
            pieces.append(self.chunk[node])
            node = self.parent[node]
        return tuple(reversed(pieces))


def _territory_clear(automaton, node, piece, chosen):
    """True when every state whose deepest state with a child through piece is
    node, node itself aside, has piece in its continuation row.

    Those are the states of node's failure subtree outside the subtrees of
    deeper states that have a child through piece."""
    number, size, node_of = automaton.number, automaton.size, automaton.node_of
    children, depth = automaton.children, automaton.depth
    position = number[node] + 1
    end = number[node] + size[node]
    while position < end:
        state = node_of[position]
        if piece in children[state] and depth[state] >= 2:
            position += size[state]
            continue
        if chosen.get(state) != piece:
            return False
        position += 1
    return True


def choose_continuations(automaton):
    """Child of every state for its continuation row, and the ranges of each pair key.

    The range of a state Q with a child through c covers Q's failure subtree
    and is left out when every state it would decide has c in its own
    continuation row. A state with several children takes the child whose
    range that saves, and among those the one whose key carries the most
    ranges, so that keys stay balanced."""
    children, depth = automaton.children, automaton.depth
    number, size, node_of = automaton.number, automaton.size, automaton.node_of
    members = {}
    for node in automaton.order[1:]:
        if depth[node] >= 2:
            for piece in children[node]:
                members.setdefault((automaton.chunk[node], piece), []).append(node)
    load = {key: len(nodes) for key, nodes in members.items()}

    # Deeper states in the failure tree first, so a state sees its subtree's choices
    chosen = {}
    for position in range(len(node_of) - 1, -1, -1):
        node = node_of[position]
        if not children[node]:
            continue
        if depth[node] < 2:
            chosen[node] = min(children[node])
            continue
        last = automaton.chunk[node]
        saving = [piece for piece in children[node]
                  if _territory_clear(automaton, node, piece, chosen)]
        if saving:
            piece = max(saving, key=lambda p: (load[(last, p)], p))
            load[(last, piece)] -= 1
        else:
            piece = min(children[node])
        chosen[node] = piece

    # Ranges by a sweep over each key's nested subtrees, innermost first
    ranges = {}
    for key, nodes in members.items():
        last, piece = key
        kept = set()
        for node in nodes:
            if node in kept:
                continue
            if chosen.get(node) != piece or not _territory_clear(automaton, node, piece, chosen):
                kept.add(node)
        key_ranges = []
        for node in kept:
            lo = number[node]
            key_ranges.append((lo, lo + size[node] - 1, number[children[node][piece]]))
        if key_ranges:
            key_ranges.sort(key=lambda r: (r[1] - r[0], r[0]))
            ranges[key] = key_ranges
    return chosen, ranges


def compile_tables(signatures, port_ranges=(), geometry=config.FULL, seed=1):
    """Build every table; raise CapacityError naming the first limit the set exceeds."""
    return _compile(signatures, port_ranges, geometry, seed, census=None)


def census(signatures, geometry=config.FULL):
    """Every limit the set exceeds, as (name, detail), and the table counts.

    No detector is built, and chunk and short IDs are numbered in sorted order,
    so only the TriBiCa partition limits are left unchecked."""
    found = []
    tables = _compile(signatures, (), geometry, 1, census=found)
    return found, tables.stats


def _share(lists, memory, entries):
    """Base of a list in its memory, reusing an equal list already placed."""
    base = lists.get(entries)
    if base is None:
        base = len(memory)
        lists[entries] = base
        memory.extend(entries)
    return base


def _compile(signatures, port_ranges, geometry, seed, census):
    def exceeded(capacity, detail):
        if census is None:
            raise CapacityError(capacity, detail)
        census.append((capacity, detail))

    signatures = sorted(signatures, key=lambda s: s.sig_id)
    port_ranges = list(port_ranges)
    try:
        check_input(signatures, port_ranges, geometry)
    except CapacityError as error:
        if census is None:
            raise
        census.append((error.capacity, str(error).split(": ", 1)[-1]))
    rng = random.Random(seed)
    tables = Tables(geometry, signatures, port_ranges)
    outputs = {s.sig_id: (s.sig_id, rule_bits(s)) for s in signatures}
    state_w = geometry.state_w

    # Short strings and chunk sequences
    short_texts = {SHORT2: {}, SHORT3: {}}
    whole, suffixed = {}, {}
    for signature in signatures:
        pattern = signature.pattern
        length = len(pattern)
        output = outputs[signature.sig_id]
        if length == 1:
            tables.short1[pattern[0]] = output
            continue
        if length in (2, 3):
            short_texts[SHORT2 if length == 2 else SHORT3][pattern] = output
            continue
        sequence = chunks_of(pattern)
        suffix = pattern[4 * len(sequence):]
        if suffix:
            suffixed.setdefault(sequence, {})[suffix] = signature.sig_id
            if len(suffix) >= 2:
                short_texts[SHORT2 if len(suffix) == 2 else SHORT3].setdefault(suffix, None)
        else:
            whole[sequence] = signature.sig_id
    automaton = Automaton(sorted(set(whole) | set(suffixed)))
    if automaton.state_count > geometry.states:
        exceeded("chain states", f"{automaton.state_count} > {geometry.states}")
    number, fail, order = automaton.number, automaton.fail, automaton.order

    # Continuation rows and pair keys
    chosen, ranges = choose_continuations(automaton)
    largest_ranges = max((len(r) for r in ranges.values()), default=0)
    for key, key_ranges in sorted(ranges.items(), key=lambda item: -len(item[1])):
        if len(key_ranges) <= RANGES_PER_KEY:
            break
        exceeded("ranges per key", f"key ({key[0].hex()}, {key[1].hex()}) needs "
                 f"{len(key_ranges)} ranges, {RANGES_PER_KEY} fit")
        if census is None:
            break
    range_total = sum(len(r) for r in ranges.values())
    if range_total > 1 << geometry.range_w:
        exceeded("range memory", f"{range_total} ranges, {1 << geometry.range_w} fit")
    pair_keys = set(ranges)
    for node in automaton.children[0].values():
        for piece in automaton.children[node]:
            pair_keys.add((automaton.chunk[node], piece))
    if len(pair_keys) > geometry.pair_keys:
        exceeded("pair detector size", f"{len(pair_keys)} keys, {geometry.pair_keys} fit")

    # Chunk detector: first chunks, second chunks, both chunks of keys with ranges
    needed_chunks = set(automaton.children[0])
    for first, second in pair_keys:
        needed_chunks.add(second)
    for first, second in ranges:
        needed_chunks.add(first)
    for kind in (SHORT2, SHORT3):
        if len(short_texts[kind]) > geometry.capacity(kind):
            exceeded(f"{config.DETECTOR_NAMES[kind]} detector size",
                     f"{len(short_texts[kind])} keys, {geometry.capacity(kind)} fit")
    if len(needed_chunks) > geometry.capacity(CHUNK):
        exceeded("chunk detector size", f"{len(needed_chunks)} keys, {geometry.capacity(CHUNK)} fit")

    def place(kind, keys):
        if census is not None:
            return {key: address for address, key in enumerate(sorted(keys))}
        detector = tribica.build(keys, geometry.addr_w(kind), rng, config.DETECTOR_NAMES[kind])
        tables.detectors[kind] = detector
        return detector.address

    chunk_address = place(CHUNK, [chunk_key(p) for p in needed_chunks])
    tables.chunk_ids = {piece: chunk_address[chunk_key(piece)] for piece in needed_chunks}
    for kind in (SHORT2, SHORT3):
        address = place(kind, [chunk_key(t) for t in short_texts[kind]])
        for text, output in short_texts[kind].items():
            tables.short_ids[text] = address[chunk_key(text)]
            tables.items[kind][address[chunk_key(text)]] = (chunk_key(text), output)
    first_state = {automaton.chunk[n]: number[n] for n in automaton.children[0].values()}
    for piece, chunk_id in tables.chunk_ids.items():
        start = piece in first_state
        tables.items[CHUNK][chunk_id] = (chunk_key(piece), int(start), first_state.get(piece, 0))

    chunk_w = geometry.chunk_w
    pair_items = {}
    two_states = {}
    for node in automaton.children[0].values():
        for piece, child in automaton.children[node].items():
            two_states[(automaton.chunk[node], piece)] = number[child]
    for key in sorted(pair_keys):
        key_ranges = ranges.get(key, [])
        base = len(tables.ranges)
        tables.ranges.extend(key_ranges)
        two = two_states.get(key)
        packed = tables.chunk_ids[key[0]] | tables.chunk_ids[key[1]] << chunk_w
        pair_items[packed] = (packed, int(two is not None), two or 0,
                              base if key_ranges else 0, len(key_ranges))
    address = place(PAIR, list(pair_items))
    for packed, item in pair_items.items():
        tables.items[PAIR][address[packed]] = item
    for node, piece in chosen.items():
        child = automaton.children[node][piece]
        tables.continuation[number[node]] = (chunk_key(piece), number[child])

    # State lists: every whole-chunk signature on the failure chain
    state_lists = [()] * len(order)
    suffix_lists = [None] * len(order)
    empty = {}
    largest_state_list = largest_suffix_list = 0
    over_state = over_suffix = 0
    own_whole = {automaton.ends[sequence]: sig_id for sequence, sig_id in whole.items()}
    own_suffixed = {automaton.ends[sequence]: texts for sequence, texts in suffixed.items()}
    for node in order[1:]:
        own = own_whole.get(node)
        inherited = state_lists[fail[node]]
        state_lists[node] = tuple(sorted(inherited + (own,))) if own is not None else inherited
        own_suffixes = own_suffixed.get(node)
        inherited = suffix_lists[fail[node]] or empty
        if own_suffixes:
            merged = dict(inherited)
            for text, sig_id in own_suffixes.items():
                merged[text] = tuple(sorted(merged.get(text, ()) + (sig_id,)))
            suffix_lists[node] = merged
        else:
            suffix_lists[node] = inherited
        if len(state_lists[node]) > STATE_LIST_MAX:
            over_state += 1
            if over_state == 1:
                exceeded("state list", f"{state_name(automaton.chunks(node), number[node])} ends "
                         f"{len(state_lists[node])} signatures, {STATE_LIST_MAX} fit")
        largest_state_list = max(largest_state_list, len(state_lists[node]))
        for text, sig_ids in suffix_lists[node].items():
            largest_suffix_list = max(largest_suffix_list, len(sig_ids))
            if len(sig_ids) > SUFFIX_LIST_MAX:
                over_suffix += 1
                if over_suffix == 1:
                    exceeded("suffix list", f"{state_name(automaton.chunks(node), number[node])} "
                             f"and suffix {text.hex()} end {len(sig_ids)} signatures, "
                             f"{SUFFIX_LIST_MAX} fit")

    # Output and suffix detectors over shared lists
    memories = {config.STATE_LIST: [], config.SUFFIX1_LIST: [], config.SUFFIX2_LIST: [],
                config.SUFFIX3_LIST: []}
    placed = {table: {} for table in memories}
    output_items = {}
    suffix_items = {kind: {} for kind in SUFFIX_DETECTORS}
    for node in order[1:]:
        sig_ids = state_lists[node]
        if sig_ids:
            entries = tuple(outputs[s] for s in sig_ids)
            base = _share(placed[config.STATE_LIST], memories[config.STATE_LIST], entries)
            output_items[number[node]] = (number[node], base, len(entries))
        for text, sig_ids in suffix_lists[node].items():
            kind = SUFFIX1 + len(text) - 1
            table = config.SUFFIX1_LIST + len(text) - 1
            short = text[0] if len(text) == 1 else tables.short_ids[text]
            entries = tuple(outputs[s] for s in sig_ids)
            base = _share(placed[table], memories[table], entries)
            key = number[node] | short << state_w
            suffix_items[kind][key] = (key, base, len(entries))
    if len(output_items) > geometry.capacity(OUTPUT):
        exceeded("output detector size",
                 f"{len(output_items)} states with outputs, {geometry.capacity(OUTPUT)} fit")
    for kind in SUFFIX_DETECTORS:
        if len(suffix_items[kind]) > geometry.capacity(kind):
            exceeded(f"{config.DETECTOR_NAMES[kind]} detector size",
                     f"{len(suffix_items[kind])} keys, {geometry.capacity(kind)} fit")
    for table, memory in memories.items():
        if len(memory) > geometry.capacity(table):
            exceeded(f"{config.TABLE_NAMES[table]} memory",
                     f"{len(memory)} entries, {geometry.capacity(table)} fit")
    for kind, items in [(OUTPUT, output_items)] + [(k, suffix_items[k]) for k in SUFFIX_DETECTORS]:
        address = place(kind, list(items))
        for key, item in items.items():
            tables.items[kind][address[key]] = item
    tables.lists = memories

    tables.states = {automaton.chunks(n): number[n] for n in order[1:]}
    tables.state_chunks = {s: c for c, s in tables.states.items()}
    tables.stats = {
        "signatures": len(signatures),
        "states": automaton.state_count,
        "chunks": len(needed_chunks),
        "short2": len(short_texts[SHORT2]),
        "short3": len(short_texts[SHORT3]),
        "pair_keys": len(pair_keys),
        "pair_keys_with_ranges": len(ranges),
        "ranges": range_total,
        "largest_ranges": largest_ranges,
        "continuation_rows": len(chosen),
        "output_keys": len(output_items),
        "suffix1": len(suffix_items[SUFFIX1]),
        "suffix2": len(suffix_items[SUFFIX2]),
        "suffix3": len(suffix_items[SUFFIX3]),
        "state_list_entries": len(memories[config.STATE_LIST]),
        "suffix_list_entries": sum(len(memories[t]) for t in memories if t != config.STATE_LIST),
        "largest_state_list": largest_state_list,
        "largest_suffix_list": largest_suffix_list,
        "reseeds": sum(d.reseeds for d in tables.detectors if d is not None),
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
