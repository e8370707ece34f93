"""Trie-bitmap minimal perfect hash detector: build with reseeding, and lookup."""

from .config import TAG_W, tribica_levels, tribica_low_bits

MASK32 = 0xFFFFFFFF
RESEED_LIMIT = 64
SEARCH_LIMIT = 20000


class CapacityError(Exception):
    """The table image cannot hold the set. The message starts with the limit's name."""

    def __init__(self, capacity, detail=""):
        super().__init__(f"{capacity}: {detail}" if detail else capacity)
        self.capacity = capacity


def tribica_hash(key, seed):
    x = (key ^ seed) & MASK32
    x = (x + (x << 10)) & MASK32
    x ^= x >> 6
    x = (x + (x << 3)) & MASK32
    x ^= x >> 11
    x = (x + (x << 15)) & MASK32
    x ^= x >> 13
    return x


def _search(sizes, capacity, tags):
    """Exact assignment of bins to four children by backtracking."""
    order = sorted(range(len(sizes)), key=lambda i: -sizes[i])
    room = [capacity] * 4
    held = [set() for _ in range(4)]
    choice = [0] * len(sizes)
    steps = 0

    def place(position):
        nonlocal steps
        if position == len(order):
            return True
        steps += 1
        if steps > SEARCH_LIMIT:
            return False
        index = order[position]
        tried = set()
        for child in range(4):
            if room[child] < sizes[index] or held[child] & tags[index]:
                continue
            if not held[child] and room[child] in tried:
                continue
            tried.add(room[child])
            room[child] -= sizes[index]
            held[child] |= tags[index]
            choice[index] = child
            if place(position + 1):
                return True
            room[child] += sizes[index]
            held[child] -= tags[index]
        return False

    return choice if place(0) else None


def partition(sizes, capacity, tags=None):
    """Child (0..3) for each bin so that no child holds more than capacity items.

    tags, when given, is a set of low-node tags for each bin, and no child may
    get one tag twice."""
    if sum(sizes) > 4 * capacity:
        return None
    if tags is None:
        tags = [frozenset()] * len(sizes)
    order = sorted(range(len(sizes)), key=lambda i: (-sizes[i], i))
    room = [capacity] * 4
    held = [set() for _ in range(4)]
    choice = [0] * len(sizes)
    for index in order:
        free = [c for c in range(4) if room[c] >= sizes[index] and not held[c] & tags[index]]
        if not free:
            break
        child = max(free, key=lambda c: room[c])
        room[child] -= sizes[index]
        held[child] |= tags[index]
        choice[index] = child
    else:
        return choice
    return _search(sizes, capacity, tags)


class Detector:
    """One detector's trie levels, low node tags and key placement."""

    def __init__(self, addr_w):
        self.addr_w = addr_w
        self.levels = tribica_levels(addr_w)
        self.low_bits = tribica_low_bits(addr_w)
        self.seeds = [0] * (self.levels + 1)
        self.level_entries = [[0] * (1 << (addr_w + 1)) for _ in range(self.levels)]
        self.low_slots = [0] * (1 << addr_w)
        self.address = {}
        self.keys = [None] * (1 << addr_w)
        self.reseeds = 0

    def bin_w(self, level):
        return self.addr_w + 1 - 2 * level

    def bin_of(self, key, level):
        return tribica_hash(key, self.seeds[level]) >> (32 - self.bin_w(level))

    def tag_of(self, key):
        return tribica_hash(key, self.seeds[self.levels]) >> (32 - TAG_W)

    def lookup(self, key):
        """Address of key, or None, walking the structure exactly as the hardware does."""
        node = 0
        for level in range(self.levels):
            entry = self.level_entries[level][(node << self.bin_w(level)) + self.bin_of(key, level)]
            if not entry & 1:
                return None
            node = node * 4 + ((entry >> 1) & 3)
        tag = self.tag_of(key)
        base = node << self.low_bits
        hits = [s for s in range(1 << self.low_bits)
                if self.low_slots[base + s] == (1 << TAG_W) | tag]
        if not hits:
            return None
        address = base + hits[0]
        return address if self.keys[address] == key else None


def _split_level(detector, nodes, level, tagged):
    """Level entries and child key lists, or None when some node cannot be split."""
    bin_w = detector.bin_w(level)
    child_capacity = 1 << (detector.addr_w - 2 * level - 2)
    entries = [0] * (1 << (detector.addr_w + 1))
    children = [[] for _ in range(4 * len(nodes))]
    for node, members in enumerate(nodes):
        if not members:
            continue
        bins = {}
        for key in members:
            bins.setdefault(detector.bin_of(key, level), []).append(key)
        labels = sorted(bins)
        tags = None
        if tagged:
            tags = []
            for label in labels:
                found = {detector.tag_of(k) for k in bins[label]}
                if len(found) < len(bins[label]):
                    return None
                tags.append(found)
        choice = partition([len(bins[b]) for b in labels], child_capacity, tags)
        if choice is None:
            return None
        for label, child in zip(labels, choice):
            entries[(node << bin_w) + label] = 1 | (child << 1)
            children[node * 4 + child].extend(bins[label])
    return entries, children


def build(keys, addr_w, rng, name="detector"):
    """Place every key; raise CapacityError naming the detector when it cannot.

    The tag seed is drawn first, and the last level is split so that no low
    node gets one tag twice, because at full load a random split would almost
    always leave some node with two equal 16-bit tags."""
    keys = sorted(set(keys))
    detector = Detector(addr_w)
    if len(keys) > (1 << addr_w):
        raise CapacityError(f"{name} detector size", f"{len(keys)} keys, {1 << addr_w} items")
    detector.seeds[detector.levels] = rng.getrandbits(32)
    nodes = [keys]
    for level in range(detector.levels):
        last = level == detector.levels - 1
        for attempt in range(RESEED_LIMIT):
            detector.seeds[level] = rng.getrandbits(32)
            if last and attempt and attempt % 8 == 0:
                detector.seeds[detector.levels] = rng.getrandbits(32)
            split = _split_level(detector, nodes, level, last)
            if split is not None:
                break
            detector.reseeds += 1
        else:
            raise CapacityError(f"{name} partition", f"level {level} failed after {RESEED_LIMIT} seeds")
        detector.level_entries[level], children = split
        nodes = [sorted(child) for child in children]

    # A detector with no level is one low node, so only the tag seed can change
    for _attempt in range(RESEED_LIMIT if not detector.levels else 0):
        if len({detector.tag_of(k) for k in keys}) == len(keys):
            break
        detector.seeds[0] = rng.getrandbits(32)
        detector.reseeds += 1
    for node, members in enumerate(nodes):
        assert len(members) <= (1 << detector.low_bits)
        if len({detector.tag_of(k) for k in members}) < len(members):
            raise CapacityError(f"{name} partition", f"low-node tags failed after {RESEED_LIMIT} seeds")
        for slot, key in enumerate(members):
            address = (node << detector.low_bits) + slot
            detector.low_slots[address] = (1 << TAG_W) | detector.tag_of(key)
            detector.address[key] = address
            detector.keys[address] = key
    return detector
