#!/usr/bin/env python3
"""Write the parser unit test's expected descriptors for every test pcap."""

import argparse
import struct
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
OWN_CASES = Path(__file__).resolve().parent / "cases"
OUT = Path(__file__).resolve().parent / "expected"
SCRIPT = "dv/unit/parser/gen_parser_expect.py"

sys.path.insert(0, str(Path(__file__).resolve().parent))
import parser_expect  # noqa: E402


def read_pcap(path):
    data = path.read_bytes()
    magic = struct.unpack_from("<I", data, 0)[0]
    if magic != 0xA1B2C3D4:
        raise ValueError(f"{path}: not a little-endian microsecond pcap")
    frames = []
    at = 24
    while at < len(data):
        _, _, included, original = struct.unpack_from("<IIII", data, at)
        if included != original:
            raise ValueError(f"{path}: frame cut by the capture")
        at += 16
        frames.append(data[at:at + included])
        at += included
    return frames


def read_side(path):
    rows = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].split()
        if line:
            rows.append((int(line[0]), int(line[1])))
    return rows


def reference_model():
    """The project's reference parser model, when it exists."""
    sys.path.insert(0, str(ROOT / "dv" / "ref"))
    try:
        from mgd_ref import parser_model
    except ImportError:
        return None
    return parser_model


FIELDS = ("pkt_class", "pkt_len", "src_ip", "dst_ip", "src_port", "dst_port", "protocol", "ipv6",
          "payload_offset", "payload_len", "tcp_seq", "tcp_flags")


def fields(desc):
    return tuple(int(getattr(desc, name)) for name in FIELDS)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    reference = reference_model()
    if reference is None:
        print("note: mgd_ref.parser_model not found, parser_expect.py gives every expectation",
              file=sys.stderr)
    OUT.mkdir(exist_ok=True)

    # The project's pcaps are checked against the reference model, and this
    # unit's own frames against parser_expect.py, each compared with the other
    sources = [(CASES, reference or parser_expect, parser_expect),
               (OWN_CASES, parser_expect, reference or parser_expect)]
    counts = [0] * 9
    disagreements = 0
    case_lines = [f"# parser unit test cases and expectations, written by {SCRIPT}"]
    for folder, model, other in sources:
        model_name = "mgd_ref.parser_model" if model is reference else "parser_expect.py"
        names = sorted(path.stem for path in folder.glob("*.pcap"))
        if not names:
            sys.exit(f"no pcaps in {folder}")
        for name in names:
            frames = read_pcap(folder / f"{name}.pcap")
            side = read_side(folder / f"{name}.ingress.txt")
            if len(side) != len(frames):
                sys.exit(f"{name}: {len(frames)} frames but {len(side)} side-file rows")
            lines = [f"# {name}.pcap expected parser descriptors from {model_name}, "
                     f"written by {SCRIPT}",
                     "# class len src_ip dst_ip src_port dst_port protocol ipv6 "
                     "payload_offset payload_len tcp_seq tcp_flags"]
            for index, (frame, (_, mac_error)) in enumerate(zip(frames, side)):
                expected = fields(model.parse(frame, bool(mac_error)))
                second = fields(other.parse(frame, bool(mac_error)))
                if second != expected:
                    disagreements += 1
                    lines.insert(2, f"# frame {index}: the other model gives class {second[0]}")
                    print(f"{name} frame {index}: {model_name} gives {expected}, "
                          f"the other model gives {second}", file=sys.stderr)
                counts[expected[0]] += 1
                lines.append(" ".join(f"{value:x}" for value in expected))
            (OUT / f"{name}.expect.txt").write_text("\n".join(lines) + "\n")
            pcap = (folder / name).relative_to(ROOT)
            case_lines.append(f"{pcap} {(OUT / name).relative_to(ROOT)}.expect.txt")
    (OUT / "cases.txt").write_text("\n".join(case_lines) + "\n")
    print("frames per class:", " ".join(str(count) for count in counts))
    if disagreements:
        print(f"{disagreements} frames where the two models disagree", file=sys.stderr)
    if 0 in counts:
        sys.exit("some class is never hit")


if __name__ == "__main__":
    main()
