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
WORD_BITS = 128
WORD_BYTES = 16
SHORT1_ADDR_W = 8

MAGIC = 0x4D474449
FORMAT_VERSION = 1
HEADER_WORDS = 4
SEED_WORDS = 14
PORT_RANGE_WORDS = 32
SHORT1_WORDS = 256
TRAILER_WORDS = 1

# Detector order in the image and as table_id_e
CHUNK, SHORT2, SHORT3, PAIR, SUFFIX1, SUFFIX2, SUFFIX3 = range(7)
SHORT1_TABLE = 7
DETECTOR_NAMES = ("chunk", "short2", "short3", "pair", "suffix1", "suffix2", "suffix3")
SECTION_LOW = 14
SECTION_ITEMS = 15

ACTION_PASS, ACTION_ALERT, ACTION_DROP, ACTION_DROP_FLOW = range(4)
ACTION_NAMES = {"pass": 0, "alert": 1, "drop": 2, "drop-flow": 3}
PROTO_TCP = 1
PROTO_UDP = 2

CELL_BYTES = 64
BANKS = 8
BANK_CELLS = 1024
CELL_W = 13
PKT_GEN_W = 8


def tribica_levels(addr_w):
    return (addr_w - 3) // 2


def tribica_low_bits(addr_w):
    return addr_w - 2 * tribica_levels(addr_w)


def words_for(bits):
    return (bits + WORD_BITS - 1) // WORD_BITS


@dataclass(frozen=True)
class Geometry:
    name: str
    config_id: int
    slices: int
    sig_w: int
    chunk_w: int
    short2_w: int
    short3_w: int
    pair_w: int
    suffix_w: int
    pair_slots: int = 8
    suffix_slots: int = 4

    @property
    def signatures(self):
        return 1 << self.sig_w

    @property
    def state_w(self):
        return self.chunk_w + 1

    @property
    def root(self):
        return (1 << self.state_w) - 1

    @property
    def multi_base(self):
        return 1 << self.chunk_w

    @property
    def multi_states(self):
        return (1 << self.chunk_w) - 1

    @property
    def output_w(self):
        return 1 + self.sig_w + RULE_W

    @property
    def pair_slot_w(self):
        return 2 + 2 * self.state_w + self.sig_w + RULE_W

    @property
    def suffix_slot_w(self):
        return 1 + 2 * self.state_w + self.sig_w + RULE_W

    @property
    def suffix_key_w(self):
        return self.chunk_w + self.short3_w

    def addr_w(self, detector):
        return (self.chunk_w, self.short2_w, self.short3_w, self.pair_w,
                self.suffix_w, self.suffix_w, self.suffix_w)[detector]

    def item_w(self, detector):
        if detector == CHUNK:
            return 32 + 1 + self.output_w
        if detector in (SHORT2, SHORT3):
            return 24 + self.output_w
        if detector == PAIR:
            return 2 * self.chunk_w + self.state_w + self.pair_slots * self.pair_slot_w
        return self.suffix_key_w + self.suffix_slots * self.suffix_slot_w

    def item_words(self, detector):
        return words_for(self.item_w(detector))

    def level_words(self, detector):
        # 2^(A+1) entries of 4 bits, 32 to a word
        return (1 << (self.addr_w(detector) + 1)) // 32

    def low_words(self, detector):
        return (1 << self.addr_w(detector)) // 4

    def detector_sections(self, detector):
        """(section id, word count) in image order."""
        levels = tribica_levels(self.addr_w(detector))
        sections = [(level, self.level_words(detector)) for level in range(levels)]
        sections.append((SECTION_LOW, self.low_words(detector)))
        sections.append((SECTION_ITEMS, (1 << self.addr_w(detector)) * self.item_words(detector)))
        return sections

    def detector_words(self, detector):
        return sum(words for _, words in self.detector_sections(detector))

    @property
    def image_words(self):
        return (HEADER_WORDS + SEED_WORDS + PORT_RANGE_WORDS
                + sum(self.detector_words(d) for d in range(7)) + SHORT1_WORDS + TRAILER_WORDS)

    @property
    def image_bytes(self):
        return self.image_words * WORD_BYTES

    @property
    def geometry_bytes(self):
        return bytes([self.sig_w, self.chunk_w, self.short2_w, self.short3_w,
                      self.pair_w, self.suffix_w, self.pair_slots, self.suffix_slots])


FULL = Geometry("full", 0, 10, 13, 14, 12, 13, 14, 12)
PNR = Geometry("pnr", 1, 2, 10, 11, 9, 10, 11, 9)


def by_name(name):
    return {"full": FULL, "pnr": PNR}[name]
