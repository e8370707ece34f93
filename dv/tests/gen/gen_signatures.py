#!/usr/bin/env python3
"""Write the signature sets in dv/tests/cases/signatures/."""

import random
import string
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "ref"))

from mgd_ref.compiler import PortRange, Rule, Signature, format_signature  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases" / "signatures"
SCRIPT = "dv/tests/gen/gen_signatures.py"
TEXT = (string.ascii_letters + string.digits + " /.-_=:?&%").encode()


def write(name, note, signatures, port_ranges=()):
    lines = [f"# written by {SCRIPT}", f"# {note}"]
    lines += [f"port {p.group} {p.lo} {p.hi}" for p in port_ranges]
    lines += [format_signature(s) for s in signatures]
    (CASES / f"{name}.sigs").write_text("\n".join(lines) + "\n", encoding="ascii")


def numbered(patterns, start=0, rule=Rule()):
    return [Signature(start + i, p, rule) for i, p in enumerate(patterns)]


# Directed families

def dr02():
    a, b, c = b"alfa", b"brav", b"char"
    xs = [b"xra%d" % i for i in range(1, 5)]
    ys = [b"yan%d" % j for j in range(1, 6)]
    return [a + b + c] + [x + a + b for x in xs] + [y + b for y in ys]


def handover():
    """EVILCODE split across two packets, and ABCDEFGH, which only the pair entry
    (ABCD, EFGH) reaches, beside ZZZZABCDQQQQ."""
    return [b"EVILCODE", b"ABCDEFGH", b"ZZZZABCDQQQQ"]


def periodic():
    sleds = [b"\x90" * n for n in (1, 2, 3, 4, 5, 7, 8, 12, 16, 17, 31, 32, 33, 64, 100, 127, 128)]
    return sleds + [b"B" * 128, b"AB" * 64, b"abc" * 42, b"\x00\x01\x02\x03\x04" * 25]


def periodic_fit():
    """Sleds with at most four whole-chunk lengths."""
    sleds = [b"\x90" * n for n in (1, 2, 3, 4, 5, 7, 8, 16, 17, 31, 33, 64, 127, 128)]
    return sleds + [b"B" * 128, b"AB" * 64, b"abc" * 42, b"\x00\x01\x02\x03\x04" * 25]


def nested():
    return [b"a", b"ab", b"abc", b"abcd", b"bcd", b"abcdefgh", b"efgh", b"cdefghij",
            b"abcdefghijklmnop", b"ijklmnop", b"mnop", b"efghijkl", b"fghij", b"defghijklm",
            b"abcdefghijklmnopqrstuvwx", b"mnopqrstuvwx", b"qrst", b"ghijklmnopqrs"]


def overlap():
    return [b"abcab", b"XYXYXYXYXY", b"aaaab", b"abaababaab", b"\x00\x00\x00\x00\x00",
            b"ABCDABCDABC", b"ABCDABCE", b"ABCDABCDABCDABCD", b"xyzxyzxyzxyzx", b"QQQQQQQQQ"]


def short():
    return [b"!", b"~#", b"%&@", b"\xff", b"\xfe\xfd", b"\x01\x02\x03", b"Z", b"zz", b"zzz"]


def prefixes():
    stems = [b"GET /index.html", b"GET /index.php", b"GET /index.phtml", b"GET /in",
             b"GET /index.", b"GET /images/logo.gif", b"POST /cgi-bin/login.cgi",
             b"POST /cgi-bin/", b"POST /cgi-bin/admin.cgi?user=", b"User-Agent: Mozilla",
             b"User-Agent: curl/", b"User-Agent: "]
    return stems


def shared_endings(count):
    """Unrelated 4-byte prefixes in front of one 8-byte ending."""
    return [b"%04d" % i + b"#shared#" for i in range(count)]


def php_endings():
    return [b"user.php?", b"auth.php?", b"shop.php?", b"view.php?", b"edit.php?"]


def php_parents(count):
    """Parents X.php that each branch to ?id= and ?op=, all on two pair keys."""
    parents = [b"p%03d" % i + b".php" for i in range(count)]
    return [parent + tail for parent in parents for tail in (b"?id=", b"?op=")]


def nop_runs(longest):
    """Whole-chunk runs of 0x90 from 4 bytes up, all nested in the longest."""
    return [b"\x90" * length for length in range(4, longest + 1, 4)]


def distinct_chunks(rng, count, length):
    """Signatures whose chunks are all different, so nothing is shared."""
    seen, patterns = set(), []
    while len(patterns) < count:
        pattern = _binary(rng, length)
        pieces = {pattern[i:i + 4] for i in range(0, length - 3, 4)}
        if len(pieces) == length // 4 and not pieces & seen:
            seen |= pieces
            patterns.append(pattern)
    return patterns


def evil_nested(count):
    """EVIL, then pairs B EVIL and A B EVIL, so each list nests two or three entries."""
    patterns = [b"EVIL"]
    for index in range((count - 1) // 2):
        second = b"B" + index.to_bytes(3, "big")
        first = b"A" + index.to_bytes(3, "big")
        patterns += [second + b"EVIL", first + second + b"EVIL"]
    return patterns


def six_byte(rng, count):
    """A chunk and two bytes, every two-byte ending different."""
    endings = rng.sample(range(1 << 16), count)
    return [_binary(rng, 4) + ending.to_bytes(2, "big") for ending in endings]


# The 8,192-signature set
#
# Lengths follow a content-string mix (mostly 8 to 31 bytes, a tail to 128).
# Most signatures start with a stem drawn Zipf-like from a pool of protocol
# words and binary headers, many carry a second stem, and a few are nested
# substrings of others or periodic runs. The mix was fixed before the set was
# first compiled.

LENGTH_MIX = ((1, 3, 0.03), (4, 7, 0.15), (8, 15, 0.40), (16, 31, 0.28), (32, 63, 0.10),
              (64, 128, 0.04))


def _length(rng):
    roll = rng.random()
    for lo, hi, share in LENGTH_MIX:
        if roll < share:
            return rng.randint(lo, hi)
        roll -= share
    return rng.randint(64, 128)


def _text(rng, length):
    return bytes(rng.choice(TEXT) for _ in range(length))


def _binary(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def set_8192(rng, count=8192):
    stems = []
    for index in range(640):
        length = rng.randint(4, 40)
        stems.append(_text(rng, length) if index % 3 else _binary(rng, length))
    weights = [1.0 / (rank + 1) ** 0.9 for rank in range(len(stems))]
    seen, patterns = set(), []
    while len(patterns) < count:
        length = _length(rng)
        roll = rng.random()
        if roll < 0.04 and patterns:
            source = rng.choice(patterns)
            start = rng.randrange(len(source))
            pattern = source[start:start + length]
        elif roll < 0.05:
            unit = _binary(rng, rng.randint(1, 3))
            pattern = (unit * 128)[:length]
        elif roll < 0.70:
            pattern = rng.choices(stems, weights)[0]
            if rng.random() < 0.4:
                pattern += rng.choices(stems, weights)[0]
            pattern = (pattern + _text(rng, length))[:length]
        else:
            pattern = _text(rng, length) if rng.random() < 0.6 else _binary(rng, length)
        if pattern and pattern not in seen:
            seen.add(pattern)
            patterns.append(pattern)
    return numbered(patterns)


# Slice test images (make-pnr sizes)

def slice_rules(rng, patterns, start):
    signatures = []
    for index, pattern in enumerate(patterns):
        roll = rng.random()
        if roll < 0.55:
            rule = Rule(prio=rng.randrange(8), action=rng.randrange(4), stat_group=rng.randrange(32))
        elif roll < 0.70:
            offset = rng.randrange(0, 40)
            rule = Rule(offset=offset, depth=len(pattern) + rng.randrange(0, 200),
                        prio=rng.randrange(8), action=rng.randrange(4), stat_group=rng.randrange(32))
        elif roll < 0.85:
            rule = Rule(protocols=rng.choice((1, 2)), prio=rng.randrange(8),
                        action=rng.randrange(4), stat_group=rng.randrange(32))
        else:
            rule = Rule(port_groups=1 << rng.randrange(4), prio=rng.randrange(8),
                        action=rng.randrange(4), stat_group=rng.randrange(32))
        signatures.append(Signature(start + index, pattern, rule))
    return signatures


SLICE_PORTS = (PortRange(0, 80, 80), PortRange(1, 443, 443), PortRange(2, 1000, 1999),
               PortRange(3, 5000, 5001), PortRange(0, 8080, 8080))


def slice_set(rng, variant):
    directed = dr02() + periodic_fit() + nested() + overlap() + short() + prefixes()
    directed += [b"\x00"]
    extra = set()
    while len(extra) < 120:
        extra.add(_text(rng, rng.randint(4, 40)) if rng.random() < 0.7 else _binary(rng, rng.randint(4, 24)))
    patterns = list(dict.fromkeys(directed + sorted(extra)))
    if variant == "b":
        patterns = patterns[::2] + [b"epoch-b-only", b"EPOCHB"]
    signatures = slice_rules(rng, patterns, 0 if variant == "a" else 300)
    # A drop signature behind the zero byte
    for index, signature in enumerate(signatures):
        if signature.pattern == b"\x00":
            signatures[index] = Signature(signature.sig_id, signature.pattern, Rule(prio=1, action=1))
    drop = Rule(prio=200, action=2, stat_group=7)
    signatures.append(Signature(signatures[-1].sig_id + 1, b"DROPME!", drop))
    return signatures


def main():
    CASES.mkdir(parents=True, exist_ok=True)
    rng = random.Random(20240)
    write("dr02", "DR-02: ABC, XiAB for i = 1..4, YjB for j = 1..5", numbered(dr02()))
    write("periodic", "runs and sleds of several lengths", numbered(periodic()))
    write("periodic_fit", "runs and sleds that fit the pair slots", numbered(periodic_fit()))
    write("nested", "nested signatures", numbered(nested()))
    write("overlap", "self-overlapping signatures", numbered(overlap()))
    write("short", "one- to three-byte signatures", numbered(short()))
    write("prefixes", "prefix sharing", numbered(prefixes()))
    write("shared_endings_9", "nine 12-byte signatures sharing their last 8 bytes",
          numbered(shared_endings(9)))
    write("shared_endings_1000", "1,000 12-byte signatures sharing their last 8 bytes",
          numbered(shared_endings(1000)))
    write("php_endings", "five 9-byte signatures ending in one chunk and one byte",
          numbered(php_endings()))
    write("php_parents_17", "17 parents ending in .php, each followed by ?id= and ?op=",
          numbered(php_parents(17)))
    write("php_parents_33", "33 parents ending in .php, each followed by ?id= and ?op=",
          numbered(php_parents(33)))
    write("nop_runs_36", "whole-chunk runs of 0x90 of 4 to 36 bytes", numbered(nop_runs(36)))
    write("nop_runs_32", "whole-chunk runs of 0x90 of 4 to 32 bytes", numbered(nop_runs(32)))
    write("distinct_20_pnr", "1,024 signatures of 20 bytes with no shared chunk",
          numbered(distinct_chunks(random.Random(20), 1024, 20)))
    write("distinct_128_pnr", "1,024 signatures of 128 bytes with no shared chunk",
          numbered(distinct_chunks(random.Random(128), 1024, 128)))
    write("evil_nested", "EVIL nested in 8,190 signatures, 20,476 state list entries",
          numbered(evil_nested(8191)))
    write("evil_nested_pnr", "EVIL nested in 1,022 signatures", numbered(evil_nested(1023)))
    write("six_byte_8192", "8,192 signatures of a chunk and two distinct bytes",
          numbered(six_byte(random.Random(24), 8192)))
    write("six_byte_1024", "1,024 signatures of a chunk and two distinct bytes",
          numbered(six_byte(random.Random(25), 1024)))
    write("set_8192", "8,192 signatures of 1 to 128 bytes with heavy prefix sharing",
          set_8192(random.Random(8192)))
    write("slice_a", "engine slice image A (make pnr)", slice_set(rng, "a"), SLICE_PORTS)
    write("slice_b", "engine slice image B (make pnr), loaded by the epoch switch",
          slice_set(rng, "b"), SLICE_PORTS[:3])
    write("handover", "a continued flow's chain handover: EVILCODE, ABCDEFGH, ZZZZABCDQQQQ",
          numbered(handover()))


if __name__ == "__main__":
    main()
