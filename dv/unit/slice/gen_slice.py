#!/usr/bin/env python3
"""Write the engine-slice test cases (images, cells, jobs and expected records) as hex files."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "ref"))

from mgd_ref import compiler, config, image, matcher, verdict  # noqa: E402
from mgd_ref.matcher import Carry  # noqa: E402

GEOMETRY = config.PNR
OUT = ROOT / "build" / "verif_model" / "slice"
SIGNATURES = ROOT / "dv" / "tests" / "cases" / "signatures"
CELLS = config.BANKS * config.BANK_CELLS
DATA_BITS = 512
MIN_FRAME = 60
TCP, UDP = config.PROTO_TCP, config.PROTO_UDP
GENERATION_A = 0x0105
# The dispatcher's job tag (slice and place of 64), here the low bits of the
# head cell, which the slice returns with the carry-out
TAG_W = max(1, (GEOMETRY.slices - 1).bit_length()) + 6
GENERATION_B = 0x0106

# Job control bits read by the testbench. A job waits gap cycles after the
# previous job was taken; a drain also waits for every verdict and for the
# background load to finish, and a switch flips the epoch after the gap.
CTRL_DRAIN = 1 << 0
CTRL_LOAD = 1 << 1
CTRL_SWITCH = 1 << 2


def pack(fields):
    """fields from bit 0 up: (value, width)."""
    value, offset = 0, 0
    for field, width in fields:
        assert 0 <= field < 1 << width, (field, width)
        value |= field << offset
        offset += width
    return value, offset


def ones(width):
    return (1 << width) - 1


# Packed structs of mgd_pkg at make-pnr widths

def carry_fields(carry, masked=False):
    """carry_t; with masked, the mask of the bits the testbench compares."""
    state_w, chunk_w = GEOMETRY.state_w, GEOMETRY.chunk_w
    data = carry.data
    fields = [(1, 1)]
    if masked:
        fields.append((ones(8 * len(data)), 24))
        fields.append((3, 2))
    else:
        fields.append((int.from_bytes(data, "little"), 24))
        fields.append((len(data), 2))
    # A lane at the root or without a chunk carries zeros, so every lane bit is compared
    for state, chunk in carry.lanes:
        if masked:
            fields += [(1, 1), (ones(state_w), state_w), (1, 1), (ones(chunk_w), chunk_w)]
        else:
            fields += [(int(state is not None), 1), (state or 0, state_w),
                       (int(chunk is not None), 1), (chunk or 0, chunk_w)]
    fields += [(ones(32) if masked else carry.next_seq, 32), (ones(16) if masked else carry.image_gen, 16)]
    return fields


def carry_width():
    return 1 + 24 + 2 + 4 * (2 + GEOMETRY.state_w + GEOMETRY.chunk_w) + 32 + 16


def hardware_carry(carry):
    """carry_t fields of a model carry, or an invalid carry."""
    if carry is None or not carry.valid:
        return [(0, carry_width())]
    return carry_fields(carry)


def job_bits(job):
    fields = hardware_carry(job["carry_in"])
    fields += [(job["continue_flow"], 1), (job["carry_out_en"], 1), (job["seq"], 32), (job["dst_port"], 16),
               (job["src_port"], 16), (job["protocols"], 2), (len(job["payload"]), 14),
               (job["offset"], 14), (job["head"] & ((1 << TAG_W) - 1), TAG_W), (job["head"], config.CELL_W),
               (job["gen"], config.PKT_GEN_W)]
    return pack(fields)


def verdict_bits(job, result, masked=False):
    sig_w = GEOMETRY.sig_w
    fields = [(ones(16) if masked else job["image_gen"], 16), (1 if masked else job["epoch"], 1),
              (1 if masked else int(job["mismatch"]), 1)]
    for index in range(config.RECORD_EVENTS):
        if index < result.recorded:
            sig, end = result.events[index]
            fields += [(ones(14), 14), (ones(sig_w), sig_w)] if masked else [(end, 14), (sig, sig_w)]
        else:
            fields += [(0, 14), (0, sig_w)]
    matched = result.matched
    fields += [(ones(5) if masked else result.recorded, 5),
               (ones(20) if masked else result.qualifying, 20),
               (ones(20) if masked else result.occurrences, 20)]
    if masked:
        decided = ones if matched else (lambda width: 0)
        fields += [(decided(5), 5), (decided(sig_w), sig_w), (decided(8), 8), (1, 1), (3, 2)]
        fields += [(ones(config.CELL_W), config.CELL_W), (ones(config.PKT_GEN_W), config.PKT_GEN_W)]
    else:
        fields += [(result.stat_group, 5), (result.deciding_sig, sig_w), (result.prio, 8),
                   (int(matched), 1), (result.action, 2), (job["head"], config.CELL_W),
                   (job["gen"], config.PKT_GEN_W)]
    return pack(fields)


def hex_line(value, width):
    return f"{value:0{(width + 3) // 4}x}"


# Images

class Image:
    def __init__(self, names, serial):
        if isinstance(names, str):
            signatures, port_ranges = compiler.read_signature_file(SIGNATURES / f"{names}.sigs")
        else:
            # Several sets in one image: IDs renumbered, repeated patterns kept once
            signatures, port_ranges, seen = [], (), set()
            for name in names:
                sigs, ports = compiler.read_signature_file(SIGNATURES / f"{name}.sigs")
                port_ranges = port_ranges or ports
                for sig in sigs:
                    if sig.pattern not in seen:
                        seen.add(sig.pattern)
                        signatures.append(compiler.Signature(len(signatures), sig.pattern, sig.rule))
        self.tables = compiler.compile_tables(signatures, port_ranges, GEOMETRY, seed=serial)
        self.data = image.write_image(self.tables, serial)
        self.parsed = image.read_image(self.data, GEOMETRY)
        self.scanner = image.TableScanner(self.parsed)

    def write(self, folder, tag):
        # Most cases share their images, so the text is made once
        if not hasattr(self, "files"):
            lines = []
            for table_id, section, word, data in image.table_writes(self.data, GEOMETRY):
                value, width = pack([(data, 128), (word, 20), (section, 4), (table_id, 4)])
                lines.append(hex_line(value, width))
            seeds = [seed for detector in self.parsed.seeds for seed in detector]
            ports = []
            for valid, lo, hi, group in self.parsed.port_ranges:
                value, width = pack([(valid, 1), (lo, 16), (hi, 16), (group, 4)])
                ports.append(hex_line(value, width))
            self.files = {"image": "\n".join(lines) + "\n",
                          "seeds": "\n".join(f"{s:08x}" for s in seeds) + "\n",
                          "ports": "\n".join(ports) + "\n"}
            self.words = len(lines)
        for kind, text in self.files.items():
            (folder / f"{kind}{tag}.hex").write_text(text)
        return self.words


# A case: jobs, the buffer and the expected records

class Case:
    def __init__(self, name, seed, images):
        self.name = name
        self.rng = random.Random(seed)
        self.images = images
        self.jobs = []
        self.free_cells = list(range(CELLS))
        self.rng.shuffle(self.free_cells)
        self.cells = {}
        self.flows = {}
        self.epoch = 0
        self.grant_percent = 100
        self.verdict_ready_percent = 100
        # The slice's saved carry: the carry-out of the last job with carry-out enabled
        self.saved = None
        self.saved_flow = None
        # Start slots lost to the chain handover, where the case predicts them
        self.handovers = None

    def junk(self, length):
        """Header and padding bytes full of signature pieces, to catch a scan outside the payload."""
        patterns = [s.pattern for s in self.images[0].tables.signatures]
        out = bytearray()
        while len(out) < length:
            out += self.rng.choice(patterns) if self.rng.random() < 0.5 else bytes([self.rng.randrange(256)])
        return bytes(out[:length])

    def store(self, frame):
        count = (len(frame) + config.CELL_BYTES - 1) // config.CELL_BYTES
        cells = [self.free_cells.pop() for _ in range(count)]
        for index, cell in enumerate(cells):
            data = frame[index * 64:index * 64 + 64]
            data += self.junk(64 - len(data))
            following = cells[index + 1] if index + 1 < count else self.rng.randrange(CELLS)
            self.cells[cell] = (data, following)
        return cells[0]

    def add(self, payload, protocols=TCP, flow=None, ports=None, carry="flow", ctrl=0, gap=0,
            carry_out=None, continue_flow=False, seq_skip=0, offset=None):
        """Queue one job. carry: "flow" (the flow's last carry-out), None, "bad_seq",
        "bad_gen" or "invalid". A continued job is scanned from the slice's saved carry, and
        its carry-in is made wrong on purpose. seq_skip moves the packet past the flow's
        expected sequence number."""
        rng = self.rng
        image_now = self.images[self.epoch]
        if offset is None:
            offset = rng.choice((54, 66, 74, 78)) if protocols == TCP else rng.choice((42, 62))
            padding = rng.choice((0, 0, 3))
        else:
            padding = 0
        frame = self.junk(offset) + payload
        frame += self.junk(max(0, MIN_FRAME - len(frame)) + padding)
        head = self.store(frame)
        fresh = {"seq": rng.randrange(1 << 32), "carry": None}
        state = fresh if flow is None else self.flows.setdefault(flow, fresh)
        seq = (state["seq"] + seq_skip) & 0xFFFFFFFF
        carry_in = state["carry"] if carry == "flow" else None
        if carry == "bad_seq" and state["carry"] is not None:
            carry_in = Carry(**{**state["carry"].__dict__, "next_seq": (seq + 1) & 0xFFFFFFFF})
        elif carry == "bad_gen" and state["carry"] is not None:
            carry_in = Carry(**{**state["carry"].__dict__, "image_gen": state["carry"].image_gen ^ 0x40})
        elif carry == "invalid":
            carry_in = Carry(valid=0)
        generation = GENERATION_A if self.epoch == 0 else GENERATION_B
        if continue_flow:
            # Only the flow of the last carry-out may continue from the saved carry
            assert flow is not None and self.saved_flow == flow and self.saved is not None
            carry_in = self.saved
        tables = image_now.tables
        result = matcher.scan_packet(tables, payload, seq, carry_in, generation)

        # The table-driven scan of the same image must agree
        events, lanes = image_now.scanner.scan(result.stream, result.carried, result.lanes_in)
        assert [e[:4] for e in events] == [(e.step, e.kind, e.sig, e.end_offset) for e in result.events]
        start = (seq - result.carried) & 0xFFFFFFFF
        assert all(result.carry_out.lanes[(start + a) % 4] == lanes[a] for a in range(4))

        src_port, dst_port = ports or (rng.choice((80, 443, 1500, 5000, 8080, 40000)),
                                       rng.randrange(1024, 65536))
        mask = verdict.port_group_mask(image_now.parsed.port_ranges, src_port, dst_port)
        decided = verdict.decide(result.events, protocols, mask)
        carry_out_en = int(protocols == TCP) if carry_out is None else carry_out
        if continue_flow:
            # Tags that pass, three bytes and root lanes, so a slice that reads it fails
            carry_in = Carry(data=b"\xfd\xfe\xff", lanes=[(None, None)] * 4, next_seq=seq,
                             image_gen=generation)
        job = {"payload": payload, "protocols": protocols, "offset": offset, "head": head,
               "gen": rng.randrange(256), "seq": seq, "src_port": src_port, "dst_port": dst_port,
               "carry_in": carry_in, "continue_flow": int(continue_flow),
               "carry_out_en": carry_out_en, "ctrl": ctrl, "gap": gap,
               "epoch": self.epoch, "image_gen": generation, "mismatch": result.mismatch,
               "verdict": decided, "carry_out": result.carry_out, "stream_len": len(result.stream)}
        self.jobs.append(job)
        if flow is not None:
            state["seq"] = (seq + len(payload)) & 0xFFFFFFFF
            if carry_out_en:
                state["carry"] = result.carry_out
        if carry_out_en:
            self.saved, self.saved_flow = result.carry_out, flow
        return job

    def switch(self):
        self.epoch ^= 1

    def syn(self, flow):
        """A new flow whose carry holds no valid byte, as after a SYN."""
        seq = self.rng.randrange(1 << 32)
        generation = GENERATION_A if self.epoch == 0 else GENERATION_B
        carry = Carry(data=b"", lanes=[(None, None)] * 4, next_seq=seq, image_gen=generation)
        self.flows[flow] = {"seq": seq, "carry": carry}

    def write(self):
        folder = OUT / self.name
        folder.mkdir(parents=True, exist_ok=True)
        writes = [self.images[0].write(folder, 0), self.images[1].write(folder, 1)]
        cell_lines = []
        for cell in sorted(self.cells):
            data, following = self.cells[cell]
            value, width = pack([(int.from_bytes(data, "little"), DATA_BITS),
                                 (following, config.CELL_W)])
            cell_lines.append(f"@{cell:x}")
            cell_lines.append(hex_line(value, width))
        (folder / "cells.hex").write_text("\n".join(cell_lines) + "\n")
        jobs, verdicts, masks, carries, carry_masks = [], [], [], [], []
        widths = set()
        for job in self.jobs:
            bits, width = job_bits(job)
            control, _ = pack([(job["ctrl"], 16), (job["gap"], 16)])
            jobs.append(hex_line(control << width | bits, width + 32))
            widths.add(("job", width))
            value, width = verdict_bits(job, job["verdict"])
            mask, _ = verdict_bits(job, job["verdict"], masked=True)
            verdicts.append(hex_line(value, width))
            masks.append(hex_line(mask, width))
            widths.add(("verdict", width))
            if job["carry_out_en"]:
                value, width = pack(carry_fields(job["carry_out"]))
                mask, _ = pack(carry_fields(job["carry_out"], masked=True))
                head_gen, _ = pack([(job["head"], config.CELL_W), (job["gen"], config.PKT_GEN_W)])
                carries.append(hex_line(head_gen << width | value, width + 21))
                carry_masks.append(hex_line(mask, width))
                widths.add(("carry", width))
        streams = [f"{job['stream_len']:04x}" for job in self.jobs]
        for name, lines in (("jobs", jobs), ("verdicts", verdicts), ("verdict_masks", masks),
                            ("carries", carries), ("carry_masks", carry_masks),
                            ("streams", streams)):
            (folder / f"{name}.hex").write_text("\n".join(lines) + ("\n" if lines else ""))
        width_of = dict(widths)
        assert len(width_of) == len(widths)
        unrecorded = sum(job["verdict"].unrecorded for job in self.jobs)
        mismatches = sum(int(job["mismatch"]) for job in self.jobs)
        meta = [len(self.jobs), len(carries), writes[0], writes[1], mismatches, unrecorded,
                self.grant_percent, self.verdict_ready_percent, GENERATION_A, GENERATION_B,
                width_of.get("job", 0), width_of.get("verdict", 0), width_of.get("carry", 0),
                ones(32) if self.handovers is None else self.handovers]
        (folder / "meta.hex").write_text("\n".join(f"{m:08x}" for m in meta) + "\n")
        return len(self.jobs)



# Cases

def patterns_of(case):
    return [s.pattern for s in case.images[0].tables.signatures]


def directed(case):
    rng = case.rng
    signatures = case.images[0].tables.signatures
    for style in ("random", "text", "signatures", "candidate"):
        for length in (1, 2, 3, 4, 5, 63, 64, 65, 200, 1460):
            case.add(matcher.make_payload(rng, signatures, length, style), rng.choice((TCP, UDP)))
    for text in (b"alfabravchar", b"xra3alfabrav", b"yan5brav", b"xra1alfabravchar", b"!", b"~#",
                 b"%&@", b"abcdefghijklmnopqrstuvwx", b"ABCDABCDABCDABCD", b"XYXYXYXYXYXY"):
        for room in (0, 1, 2, 3, 7):
            body = matcher.make_payload(rng, [], room, "text")
            case.add(text + body)
            case.add(body + text, UDP)
    case.add(b"")
    case.add(b"", UDP)
    for length in (8, 100, 9000):
        case.add(b"\x90" * length)
        case.add(b"B" * length)


def dr01(case):
    case.add(b"abcd" * 4)
    case.add(b"xxabcdabcd")
    case.add(bytes(9000) + b"DROPME!")
    case.add(bytes(3000))
    case.add(b"...DROPME!...")
    case.add(b"\x00" * 16 + b"abc" * 30)
    case.add(b"q" * 200 + b"\x00")


def carries(case):
    rng = case.rng
    split = [b"alfabravchar", b"ABCDABCDABCDABCD", b"abcdefghijklmnopqrstuvwx", b"%&@", b"~#",
             b"xra2alfabrav", b"GET /index.php"]
    flow = 100
    for text in split:
        for cut in range(1, len(text)):
            for lead in (0, 1, 2, 3):
                flow += 1
                case.add(b"." * (20 + lead) + text[:cut], flow=flow)
                case.add(text[cut:] + b"-" * rng.randrange(9), flow=flow)
    # A signature over three packets, with tiny middle segments
    for cut in range(5):
        flow += 1
        case.add(b"zzabcdefgh", flow=flow)
        case.add(b"ijkl"[:cut], flow=flow)
        case.add(b"ijklmnopqrstuvwx"[cut:], flow=flow)
    # Tag mismatches and an offered carry that is not valid
    for kind in ("bad_seq", "bad_gen", "invalid", None):
        flow += 1
        case.add(b"....alfabr", flow=flow)
        case.add(b"avchar....", flow=flow, carry=kind)
    # UDP gets no carry-out
    flow += 1
    case.add(b"xxxalfa", UDP, flow=flow)


def epoch_switch(case):
    rng = case.rng
    signatures = case.images[0].tables.signatures
    for _ in range(4):
        case.add(matcher.make_payload(rng, signatures, rng.randrange(1, 600), "signatures"))
    # The load into the idle epoch runs under these packets
    case.add(matcher.make_payload(rng, signatures, 400, "signatures"), ctrl=CTRL_LOAD)
    for _ in range(30):
        case.add(matcher.make_payload(rng, signatures, rng.randrange(1, 1500), "signatures"), flow=7)
    jumbo = matcher.make_payload(rng, signatures, 8900, "signatures") + b"alfabr"
    case.add(jumbo, flow=9, ctrl=CTRL_DRAIN)
    case.switch()
    # The flow's next packet waits behind the jumbo, and is taken under the new epoch
    case.add(b"avchar" + b"epoch-b-only", flow=9, ctrl=CTRL_SWITCH, gap=600)
    signatures = case.images[1].tables.signatures
    for _ in range(20):
        case.add(matcher.make_payload(rng, signatures, rng.randrange(1, 900), "signatures"),
                 rng.choice((TCP, UDP)))
    case.add(b"EPOCHB" + b"DROPME!")


def random_mix(case):
    rng = case.rng
    signatures = case.images[0].tables.signatures
    case.grant_percent = 45
    case.verdict_ready_percent = 60
    for index in range(160):
        style = rng.choice(matcher.PAYLOAD_STYLES)
        length = rng.choice((0, 1, 2, 3, 4, 7, 60, 200, 600, 1460, 1460, 4000))
        flow = rng.randrange(6) if rng.random() < 0.6 else None
        case.add(matcher.make_payload(rng, signatures, length, style), rng.choice((TCP, TCP, UDP)),
                 flow=flow, gap=rng.choice((0, 0, 0, 1, 5, 40)))


REVIEW_SETS = ("php_endings", "shared_endings_9", "php_parents_17", "periodic", "overlap", "short",
               "nested", "prefixes", "dr02")


def review_endings(case):
    """Each signature of the review's sets alone, at the payload ends and back to back, then
    EVIL nested under the other epoch."""
    rng = case.rng
    signatures = case.images[0].tables.signatures
    for sig in signatures:
        text = matcher.make_payload(rng, [], rng.randrange(1, 9), "text")
        case.add(sig.pattern, gap=rng.choice((0, 0, 3)))
        case.add(sig.pattern + text, UDP)
        case.add(text + sig.pattern, flow=1, gap=0)
        case.add(text, flow=2, gap=0)
    for _ in range(20):
        case.add(matcher.make_payload(rng, signatures, rng.randrange(1, 1500), "signatures"),
                 rng.choice((TCP, UDP)), flow=rng.randrange(3), gap=rng.choice((0, 0, 2)))
    for length in (4, 36, 100, 1460):
        case.add(matcher.make_payload(rng, signatures, length, "candidate"))
    case.add(b"x", ctrl=CTRL_LOAD)
    for _ in range(10):
        case.add(matcher.make_payload(rng, signatures, rng.randrange(1, 400), "signatures"))
    case.add(b"y", ctrl=CTRL_DRAIN)
    case.switch()
    evil = case.images[1].tables.signatures
    case.add(b"EVIL", ctrl=CTRL_SWITCH)
    for _ in range(40):
        case.add(matcher.make_payload(rng, evil, rng.randrange(1, 1500), "signatures"),
                 flow=rng.randrange(3), gap=rng.choice((0, 0, 2)))
    for length in (64, 1460):
        case.add(matcher.make_payload(rng, evil, length, "candidate"))


def review_distinct(case):
    """1,024 signatures of 20 bytes with no shared chunks, then 1,024 of 128 bytes."""
    rng = case.rng
    for epoch in (0, 1):
        signatures = case.images[epoch].tables.signatures
        if epoch:
            case.add(b"y", ctrl=CTRL_DRAIN)
            case.switch()
            case.add(b"z", ctrl=CTRL_SWITCH)
        for index in range(60):
            length = rng.choice((20, 64, 128, 130, 600, 1460))
            case.add(matcher.make_payload(rng, signatures, length, "signatures"),
                     flow=rng.randrange(4) if index % 3 else None, gap=rng.choice((0, 0, 1)))
        for sig in rng.sample(signatures, 20):
            case.add(sig.pattern, flow=5, gap=0)
            case.add(sig.pattern[:rng.randrange(1, len(sig.pattern))], flow=6)
            case.add(sig.pattern, flow=6)
        if not epoch:
            case.add(b"x", ctrl=CTRL_LOAD)


def review_carry(case):
    """SYN then a first segment that starts with a signature's last byte, 1-byte first
    segments, splits inside a chunk, and whole-chunk matches on the last byte followed at
    once by the same flow and by others."""
    rng = case.rng
    signatures = case.images[0].tables.signatures
    long_ones = [s.pattern for s in signatures if len(s.pattern) >= 6]
    flow = 200
    for pattern in [s.pattern for s in signatures]:
        flow += 1
        case.syn(flow)
        case.add(pattern[-1:] + b"...", flow=flow)
        case.add(pattern, flow=flow, gap=0)
        flow += 1
        case.syn(flow)
        case.add(pattern[:1], flow=flow)
        case.add(pattern[1:], flow=flow, gap=rng.choice((0, 4)))
    for pattern in long_ones[:24]:
        for cut in range(1, min(len(pattern), 9)):
            flow += 1
            case.add(b"-" * rng.randrange(4) + pattern[:cut], flow=flow)
            case.add(pattern[cut:] + b"+" * rng.randrange(3), flow=flow, gap=0)
        flow += 1
        third = len(pattern) // 3
        case.add(pattern[:third], flow=flow)
        case.add(pattern[third:2 * third], flow=flow, gap=0)
        case.add(pattern[2 * third:], flow=flow, gap=0)
    whole = [s.pattern for s in signatures if len(s.pattern) % 4 == 0]
    for pattern in whole:
        flow += 1
        case.add(b"." * rng.randrange(4) + pattern, flow=flow, gap=0)
        case.add(b"next" + pattern[:2], flow=flow, gap=0)
        case.add(pattern, gap=0)
        case.add(b"other flow", flow=flow + 10000, gap=0)


def continue_split(case):
    """Signatures split at every cut across two packets of one flow, scanned back to back
    from the slice's saved carry."""
    rng = case.rng
    split = [b"alfabravchar", b"ABCDABCDABCDABCD", b"abcdefghijklmnopqrstuvwx", b"%&@", b"~#",
             b"xra2alfabrav", b"GET /index.php", b"DROPME!"]
    flow = 300
    for text in split:
        for cut in range(1, len(text)):
            for lead in (0, 1, 2, 3):
                flow += 1
                case.add(b"." * (20 + lead) + text[:cut], flow=flow, gap=0)
                case.add(text[cut:] + b"-" * rng.randrange(9), flow=flow, gap=0,
                         continue_flow=True)
    # Over three packets, with tiny and empty middle segments
    for cut in range(5):
        flow += 1
        case.add(b"zzabcdefgh", flow=flow, gap=0)
        case.add(b"ijkl"[:cut], flow=flow, gap=0, continue_flow=True)
        case.add(b"ijklmnopqrstuvwx"[cut:], flow=flow, gap=0, continue_flow=True)
    # A long packet, so the next one waits behind it
    flow += 1
    case.add(b"x" * 3001 + b"alfab", flow=flow, gap=0)
    case.add(b"ravchar", flow=flow, gap=0, continue_flow=True)
    # Short first segments, new and after a SYN, so the saved tail holds one or two bytes
    for pattern in (b"alfabravchar", b"%&@", b"~#", b"DROPME!"):
        for cut in (1, 2):
            for after_syn in (False, True):
                flow += 1
                if after_syn:
                    case.syn(flow)
                case.add(pattern[:cut], flow=flow, gap=0)
                case.add(pattern[cut:], flow=flow, gap=0, continue_flow=True)


def continue_between(case):
    """A continued flow with packets of other flows in between that keep no carry: UDP
    and TCP with carry-out disabled, also split inside a chunk."""
    rng = case.rng
    flow = 400
    for text in (b"alfabravchar", b"abcdefghijklmnopqrstuvwx", b"xra2alfabrav", b"%&@"):
        for cut in range(1, len(text)):
            flow += 1
            case.add(b"#" * rng.randrange(8) + text[:cut], flow=flow, gap=0)
            for _ in range(rng.randrange(1, 4)):
                other = rng.choice(("udp", "tcp"))
                filler = text[cut:] + text[:cut] + b"?" * rng.randrange(70)
                if other == "udp":
                    case.add(filler, UDP, gap=rng.choice((0, 0, 3)))
                else:
                    case.add(filler, flow=flow + 10000, carry_out=0, gap=0)
            case.add(text[cut:] + b"=" * rng.randrange(5), flow=flow, gap=0, continue_flow=True)


def continue_epoch(case):
    """An epoch switch between two packets of a continued flow: the second starts at the
    root, and the mismatch is counted."""
    rng = case.rng
    case.add(b"x", ctrl=CTRL_LOAD)
    case.add(b"...alfabr", flow=500, gap=0)
    case.add(b"av" + b"." * 60, flow=500, gap=0, continue_flow=True)
    case.add(b"..EPO", flow=501, ctrl=CTRL_DRAIN)
    case.switch()
    case.add(b"CHB" + b"DROPME!", flow=501, ctrl=CTRL_SWITCH, continue_flow=True)
    case.add(b"alfa", flow=501, gap=0, continue_flow=True)
    case.add(b"brav", flow=501, gap=0, continue_flow=True)
    for _ in range(10):
        case.add(matcher.make_payload(rng, case.images[1].tables.signatures, rng.randrange(1, 300),
                                      "signatures"), flow=502, gap=0,
                 continue_flow=case.saved_flow == 502)


def continue_seq(case):
    """A continued packet whose sequence number does not follow the saved carry starts at
    the root and counts, and the flow then continues from that packet."""
    flow = 600
    for skip in (1, 2, 3, 4, 1000, 0xFFFFFFFF):
        flow += 1
        case.add(b"....alfabr", flow=flow, gap=0)
        case.add(b"avchar....", flow=flow, gap=0, continue_flow=True, seq_skip=skip)
        case.add(b"alfab", flow=flow, gap=0, continue_flow=True)
        case.add(b"ravchar", flow=flow, gap=0, continue_flow=True)


def continue_random(case):
    """Random flows, continued wherever the dispatcher would continue them: the slice's
    last job was of the same flow and left a carry, and the packet is TCP in order."""
    rng = case.rng
    signatures = case.images[0].tables.signatures
    case.grant_percent = 45
    case.verdict_ready_percent = 60
    last_flow = None
    for _ in range(200):
        style = rng.choice(matcher.PAYLOAD_STYLES)
        length = rng.choice((0, 1, 2, 3, 4, 5, 7, 60, 200, 600, 1460))
        if last_flow is not None and rng.random() < 0.6:
            flow = last_flow
        else:
            flow = rng.randrange(6) if rng.random() < 0.8 else None
        protocols = rng.choice((TCP, TCP, TCP, UDP))
        continued = (protocols == TCP and flow is not None and flow == last_flow
                     and case.saved_flow == flow)
        case.add(matcher.make_payload(rng, signatures, length, style), protocols, flow=flow,
                 gap=rng.choice((0, 0, 0, 1, 5, 40)), continue_flow=continued)
        last_flow = flow


def short_rate(case, tcp_max=10, count=2000):
    """2,000 frames of one cell back to back: UDP payloads of 0 to 18 bytes and TCP payloads
    of 0 to 10 bytes behind plain headers, new flows, flows that resume from the tracker's
    carry, and flows continued from the slice's saved carry with up to 40 packets of other
    flows in between that keep no carry. Every buffer read is granted at once and every
    verdict taken, so the slice sets the pace."""
    rng = case.rng
    signatures = case.images[0].tables.signatures
    case.grant_percent = 100
    case.verdict_ready_percent = 100
    tracked = list(range(700, 716))
    held = None
    between = 0
    while len(case.jobs) < count:
        udp = rng.random() < 0.5
        length = rng.randrange(19) if udp else rng.randrange(tcp_max + 1)
        payload = matcher.make_payload(rng, signatures, length, rng.choice(matcher.PAYLOAD_STYLES))
        if held is not None and between == 0:
            case.add(payload, flow=held, offset=54, continue_flow=case.saved_flow == held)
            held = None if rng.random() < 0.3 else held
            between = rng.choice((0, 0, 1, 3, 10, 40))
        elif held is not None:
            # Packets of other flows in between leave the saved carry alone
            if udp:
                case.add(payload, UDP, offset=42)
            else:
                case.add(payload, flow=rng.choice(tracked) + 5000, offset=54, carry_out=0)
            between -= 1
        elif rng.random() < 0.2:
            held = 800 + len(case.jobs)
            case.add(payload, flow=held, offset=54)
            between = rng.choice((0, 0, 1, 3, 10, 40))
        elif rng.random() < 0.5:
            case.add(payload, flow=rng.choice(tracked), offset=54)
        elif not udp:
            case.add(payload, offset=54)
        else:
            case.add(payload, UDP, offset=42)


def short_rate_two_cells(case):
    """The same with TCP payloads of up to 18 bytes, whose frames of 65 to 72 bytes take
    two cells, ending in a run of 40 frames of 11 bytes (two cells, three scan cycles)."""
    short_rate(case, tcp_max=18)
    signatures = case.images[0].tables.signatures
    for _ in range(40):
        case.add(matcher.make_payload(case.rng, signatures, 11, "text"), offset=54)


def short_rate_long(case, cells):
    """The mix of short_rate_two_cells, ending in a run of 60 frames of the given number of
    cells, new and tracked flows. The TCP headers take 54 bytes up to the parser's limit of
    256 (long IPv6 extension headers), and half the payloads are the shortest that keep the
    frame at that many cells and give it as many scan cycles as cells, which is all the one
    read a cycle of the slice allows."""
    short_rate(case, tcp_max=18, count=1940)
    rng = case.rng
    signatures = case.images[0].tables.signatures
    tracked = list(range(900, 908))
    fewest = 4 * (cells - 1) + 1
    while len(case.jobs) < 2000:
        offset = rng.randrange(54, config.CELL_BYTES * cells - fewest + 1, 4)
        shortest = max(config.CELL_BYTES * (cells - 1) + 1 - offset, fewest)
        longest = config.CELL_BYTES * cells - offset
        length = shortest if rng.random() < 0.5 else rng.randrange(shortest, longest + 1)
        payload = matcher.make_payload(rng, signatures, length, rng.choice(matcher.PAYLOAD_STYLES))
        flow = rng.choice(tracked) if rng.random() < 0.5 else None
        case.add(payload, flow=flow, offset=offset)


def short_rate_three_cells(case):
    short_rate_long(case, 3)


def short_rate_four_cells(case):
    short_rate_long(case, 4)


def start_align(job):
    """Stream alignment of a job's first scanned byte, carried bytes included."""
    return (job["seq"] - (job["stream_len"] - len(job["payload"]))) & 3


def handover_overwritten(case):
    """DR-36: F ends in EVIL, then G scans two packets whose sequence numbers end where F's
    next packet starts, so G's saved carry has tags that would pass for F. F's next packet
    is not continued and must take the tracker's copy. Then F with an old retransmission
    between two continued packets, which must not touch the saved carry."""
    rng = case.rng
    flow = 1000
    for lead in range(4):
        for second in (b"CODE", b"EFGH", b"CODEEFGH"):
            f, g = flow + 1, flow + 2
            flow += 2
            case.add(b"." * (8 + lead) + b"EVIL", flow=f, gap=0)
            first = b"+" * rng.randrange(1, 30)
            last = b"-" * rng.randrange(4) + b"ZZZZABCD"
            start = (case.flows[f]["seq"] - len(first) - len(last)) & 0xFFFFFFFF
            case.flows[g] = {"seq": start, "carry": None}
            case.add(first, flow=g, gap=0)
            case.add(last, flow=g, gap=0, continue_flow=True)
            case.add(second + b"=" * rng.randrange(6), flow=f, gap=0)
            case.add(b"EVIL", flow=f, gap=0, continue_flow=True)
            case.add(b"CODE", flow=f, gap=0, continue_flow=True)
    for lead in range(4):
        for second in (b"CODE", b"EFGH"):
            flow += 1
            older = b"#" * lead + b"..ZZZZABCD"
            case.add(older, flow=flow, gap=0)
            recent = b"." * (8 + lead) + b"EVIL"
            case.add(recent, flow=flow, gap=0, continue_flow=True)
            # Wholly old: no carry-in, no carry-out, and the flow's next sequence stays
            expected = case.flows[flow]["seq"]
            back = (-(len(older) + len(recent))) & 0xFFFFFFFF
            case.add(older, flow=flow, gap=0, carry=None, carry_out=0, seq_skip=back)
            case.flows[flow]["seq"] = expected
            case.add(second + b"?" * rng.randrange(6), flow=flow, gap=0, continue_flow=True)


def handover_pair(case):
    """DR-37: the flow's packet ends in ZZZZABCD and the next starts with EFGH, and only
    the pair entry (ABCD, EFGH) leads to ABCDEFGH. Back to back, behind a UDP packet and
    behind a packet of another flow that takes the saved carry, at all four rotations
    between the two packets' alignments, from a new flow and from a continued one."""
    rng = case.rng
    flow = 2000
    rotations = set()
    for lead in range(4):
        for between in (None, "udp", "other"):
            for continued in (False, True):
                for second in (b"EFGH", b"QQQQ", b"EFGHQQQQ"):
                    flow += 1
                    if continued:
                        case.add(b"ABCD" + b"x" * rng.randrange(5), flow=flow, gap=0)
                    ending = case.add(b"." * lead + b"ZZZZABCD", flow=flow, gap=0,
                                      continue_flow=continued)
                    if between == "udp":
                        case.add(b"EFGH" + b"!" * rng.randrange(20), UDP, gap=0)
                    elif between == "other":
                        case.add(b"ZZZZABCD", flow=flow + 10000, gap=0)
                    following = case.add(second + b"+" * rng.randrange(6), flow=flow, gap=0,
                                         continue_flow=between != "other")
                    if between != "other":
                        rotations.add((start_align(following) - start_align(ending)) & 3)
    assert rotations == {0, 1, 2, 3}, rotations


def handover_rate(case, payload_len, count):
    """One TCP flow alone on the slice, every packet after the first continued at once.
    Each continued packet starts one cycle after the last window of the one before."""
    rng = case.rng
    signatures = case.images[0].tables.signatures
    flow = 3000
    for index in range(count):
        payload = matcher.make_payload(rng, signatures, payload_len, rng.choice(matcher.PAYLOAD_STYLES))
        case.add(payload, flow=flow, offset=54, gap=0, continue_flow=index > 0)
    case.handovers = count - 1


def handover_rate_minimum(case):
    """60-byte frames: 54 header bytes and 6 payload bytes."""
    handover_rate(case, MIN_FRAME - 54, 2000)


def handover_rate_jumbo(case):
    """9,216-byte frames."""
    handover_rate(case, 9216 - 54, 40)


CASE_BUILDERS = {"directed": directed, "dr01": dr01, "carry": carries, "epoch": epoch_switch,
                 "random": random_mix, "review_endings": review_endings,
                 "review_distinct": review_distinct, "review_carry": review_carry,
                 "continue_split": continue_split, "continue_between": continue_between,
                 "continue_epoch": continue_epoch, "continue_seq": continue_seq,
                 "continue_random": continue_random, "short_rate": short_rate,
                 "short_rate_two_cells": short_rate_two_cells,
                 "short_rate_three_cells": short_rate_three_cells,
                 "short_rate_four_cells": short_rate_four_cells,
                 "handover_overwritten": handover_overwritten, "handover_pair": handover_pair,
                 "handover_rate_minimum": handover_rate_minimum,
                 "handover_rate_jumbo": handover_rate_jumbo}

# Fixed seeds, so that a new case leaves the others alone
CASE_SEEDS = {"carry": 1000, "directed": 1001, "dr01": 1002, "epoch": 1003, "random": 1004,
              "review_carry": 1005, "review_distinct": 1006, "review_endings": 1007,
              "continue_between": 1100, "continue_epoch": 1101, "continue_random": 1102,
              "continue_seq": 1103, "continue_split": 1104, "short_rate": 1200,
              "short_rate_two_cells": 1201, "short_rate_three_cells": 1202,
              "short_rate_four_cells": 1203, "handover_overwritten": 1300, "handover_pair": 1301,
              "handover_rate_minimum": 1302, "handover_rate_jumbo": 1303}

CASE_IMAGES = {"review_endings": (REVIEW_SETS, "evil_nested_pnr"),
               "review_distinct": ("distinct_20_pnr", "distinct_128_pnr"),
               "review_carry": (REVIEW_SETS, REVIEW_SETS),
               "handover_overwritten": ("handover", "slice_b"),
               "handover_pair": ("handover", "slice_b")}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", default=sorted(CASE_BUILDERS))
    args = parser.parse_args()
    images = {}

    def image_of(names, serial):
        key = (names, serial)
        if key not in images:
            images[key] = Image(names, serial)
        return images[key]

    for name in args.cases:
        first, second = CASE_IMAGES.get(name, ("slice_a", "slice_b"))
        case_images = (image_of(first, 1), image_of(second, 2))
        case = Case(name, CASE_SEEDS[name], case_images)
        CASE_BUILDERS[name](case)
        count = case.write()
        continued = sum(job["continue_flow"] for job in case.jobs)
        print(f"{name}: {count} jobs, {continued} continued, in {OUT / name}")


if __name__ == "__main__":
    main()
