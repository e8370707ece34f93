"""Build geometry of the full-size and make-pnr configurations, as in mgd_pkg."""

from dataclasses import dataclass

RULE_W = 61
PRIORITY_W = 8
PKT_LEN_W = 14
PORT_GROUPS = 16
PORT_RANGES = 32
STAT_GROUPS = 32
RECORD_EVENTS = 16
EVENT_COUNT_W = 20
IMAGE_GEN_W = 16
EPOCHS = 2
LANES = 4
CARRY_BYTES = 3
SEED_SLOTS = 8
TAG_W = 16
LEVEL_ENTRY_W = 3
LOW_SLOT_W = 17
WORD_BITS = 128
WORD_BYTES = 16
SHORT1_ADDR_W = 8
SHORT_KEY_W = 24
CHUNK_BITS = 32

MAGIC = 0x4D474449
FORMAT_VERSION = 2
HEADER_WORDS = 4
SEED_WORDS = 16
PORT_RANGE_WORDS = 32
TRAILER_WORDS = 1

RANGES_PER_KEY = 16
STATE_LIST_MAX = 8
SUFFIX_LIST_MAX = 4
EVENTS_PER_LANE = 3 + 3 * SUFFIX_LIST_MAX + STATE_LIST_MAX

# Table IDs as table_id_e. The hashed detectors come first, in image order.
CHUNK, SHORT2, SHORT3, PAIR, SUFFIX1, SUFFIX2, SUFFIX3, OUTPUT = range(8)
SHORT1_TABLE = 8
CONTINUATION = 9
RANGE = 10
STATE_LIST = 11
SUFFIX1_LIST, SUFFIX2_LIST, SUFFIX3_LIST = 12, 13, 14
HASHED = (CHUNK, SHORT2, SHORT3, PAIR, SUFFIX1, SUFFIX2, SUFFIX3, OUTPUT)
PLAIN = (SHORT1_TABLE, CONTINUATION, RANGE, STATE_LIST, SUFFIX1_LIST, SUFFIX2_LIST, SUFFIX3_LIST)
TABLE_NAMES = ("chunk", "short2", "short3", "pair", "suffix1", "suffix2", "suffix3", "output",
               "short1", "continuation", "range", "state list", "suffix1 list", "suffix2 list",
               "suffix3 list")
DETECTOR_NAMES = TABLE_NAMES[:8]
SECTION_LOW = 14
SECTION_ITEMS = 15

# Detector kinds in scan order
KIND_SHORT1, KIND_SHORT2, KIND_SHORT3 = 0, 1, 2
KIND_SUFFIX1, KIND_SUFFIX2, KIND_SUFFIX3 = 3, 4, 5
KIND_STATE = 6

ACTION_PASS, ACTION_ALERT, ACTION_DROP, ACTION_DROP_FLOW = range(4)
ACTION_NAMES = {"pass": 0, "alert": 1, "drop": 2, "drop-flow": 3}
PROTO_TCP = 1
PROTO_UDP = 2

CELL_BYTES = 64
BANKS = 8
BANK_CELLS = 1024
CELL_W = 13
PKT_GEN_W = 16


def tribica_levels(addr_w):
    return (addr_w - 3) // 2


def tribica_low_bits(addr_w):
    return addr_w - 2 * tribica_levels(addr_w)


def words_for(bits):
    return (bits + WORD_BITS - 1) // WORD_BITS


def count_w(largest):
    return largest.bit_length()


@dataclass(frozen=True)
class Geometry:
    name: str
    config_id: int
    slices: int
    sig_w: int
    state_w: int
    chunk_w: int
    short2_w: int
    short3_w: int
    pair_w: int
    pair_keys: int
    range_w: int
    output_w: int
    suffix_ws: tuple
    state_list_w: int
    suffix_list_ws: tuple

    @property
    def signatures(self):
        return 1 << self.sig_w

    @property
    def states(self):
        return 1 << self.state_w

    @property
    def short_id_w(self):
        return max(self.short2_w, self.short3_w)

    @property
    def suffix_keys(self):
        return sum(1 << w for w in self.suffix_ws)

    @property
    def list_entries(self):
        return (1 << self.state_list_w) + sum(1 << w for w in self.suffix_list_ws)

    @property
    def suffix_key_w(self):
        return self.state_w + self.short_id_w

    @property
    def suffix_base_w(self):
        return max(self.suffix_list_ws)

    @property
    def sig_out_w(self):
        return 1 + self.sig_w + RULE_W

    @property
    def entry_w(self):
        return self.sig_w + RULE_W

    def addr_w(self, table):
        """Address width of a table: items are 2^w."""
        if table in (SUFFIX1, SUFFIX2, SUFFIX3):
            return self.suffix_ws[table - SUFFIX1]
        if table in (SUFFIX1_LIST, SUFFIX2_LIST, SUFFIX3_LIST):
            return self.suffix_list_ws[table - SUFFIX1_LIST]
        return {CHUNK: self.chunk_w, SHORT2: self.short2_w, SHORT3: self.short3_w,
                PAIR: self.pair_w, OUTPUT: self.output_w, SHORT1_TABLE: SHORT1_ADDR_W,
                CONTINUATION: self.state_w, RANGE: self.range_w,
                STATE_LIST: self.state_list_w}[table]

    def capacity(self, table):
        """Keys or items the compiler may use in a table."""
        if table == PAIR:
            return self.pair_keys
        return 1 << self.addr_w(table)

    def item_w(self, table):
        """Packed width of one item, as the struct in mgd_pkg."""
        if table == CHUNK:
            return CHUNK_BITS + 1 + self.state_w
        if table in (SHORT2, SHORT3):
            return SHORT_KEY_W + self.sig_out_w
        if table == SHORT1_TABLE:
            return self.sig_out_w
        if table == PAIR:
            return (2 * self.chunk_w + 1 + self.state_w + self.range_w
                    + count_w(RANGES_PER_KEY))
        if table == RANGE:
            return 3 * self.state_w
        if table == CONTINUATION:
            return 1 + CHUNK_BITS + self.state_w
        if table == OUTPUT:
            return self.state_w + self.state_list_w + count_w(STATE_LIST_MAX)
        if table in (SUFFIX1, SUFFIX2, SUFFIX3):
            return self.suffix_key_w + self.suffix_base_w + count_w(SUFFIX_LIST_MAX)
        return self.entry_w

    def detector_sections(self, detector):
        """(section id, word count) of a hashed detector in image order."""
        addr_w = self.addr_w(detector)
        sections = [(level, (1 << (addr_w + 1)) // 32) for level in range(tribica_levels(addr_w))]
        sections.append((SECTION_LOW, (1 << addr_w) // 4))
        sections.append((SECTION_ITEMS, 1 << addr_w))
        return sections

    def table_sections(self, table):
        if table in HASHED:
            return self.detector_sections(table)
        return [(SECTION_ITEMS, 1 << self.addr_w(table))]

    def table_words(self, table):
        return sum(words for _, words in self.table_sections(table))

    @property
    def image_words(self):
        return (HEADER_WORDS + SEED_WORDS + PORT_RANGE_WORDS
                + sum(self.table_words(t) for t in HASHED + PLAIN) + TRAILER_WORDS)

    @property
    def image_bytes(self):
        return self.image_words * WORD_BYTES

    @property
    def geometry_bytes(self):
        return bytes([self.sig_w, self.state_w, self.chunk_w, self.short2_w, self.short3_w,
                      self.pair_w, self.range_w, self.output_w, *self.suffix_ws,
                      self.state_list_w, *self.suffix_list_ws,
                      STATE_LIST_MAX << 4 | SUFFIX_LIST_MAX])

    def sram_bits(self, table):
        """RAM bits of one table in one lane and epoch: levels, low slots and items."""
        items = (1 << self.addr_w(table)) * self.item_w(table)
        if table not in HASHED:
            return items
        addr_w = self.addr_w(table)
        levels = tribica_levels(addr_w) * (1 << (addr_w + 1)) * LEVEL_ENTRY_W
        return levels + (1 << addr_w) * LOW_SLOT_W + items

    @property
    def lane_sram_bits(self):
        return sum(self.sram_bits(t) for t in HASHED + PLAIN)

    @property
    def block_sram_bits(self):
        return self.lane_sram_bits * LANES * EPOCHS * self.slices


FULL = Geometry("full", 0, 10, 13, 18, 15, 13, 13, 16, 40960, 15, 16, (14, 13, 13), 15,
                (14, 13, 13))
PNR = Geometry("pnr", 1, 2, 10, 15, 12, 10, 10, 13, 5120, 12, 13, (11, 10, 10), 12,
               (11, 10, 10))


def by_name(name):
    return {"full": FULL, "pnr": PNR}[name]
