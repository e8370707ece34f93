#!/usr/bin/env python3
"""Compile a signature file into a table image."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mgd_ref import compiler, config, image  # noqa: E402
from mgd_ref.tribica import CapacityError  # noqa: E402

FAULTS = ("crc", "length", "magic", "version", "config", "geometry", "truncated")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("signatures", help="signature file (id, hex bytes, rule fields)")
    parser.add_argument("-o", "--output", help="image file to write")
    parser.add_argument("--config", choices=("full", "pnr"), default="full")
    parser.add_argument("--seed", type=int, default=1, help="seed of the level-hash PRNG")
    parser.add_argument("--serial", type=int, default=0, help="image serial in header word 2")
    parser.add_argument("--bad", choices=FAULTS, help="write an image with this one fault")
    parser.add_argument("--census", action="store_true",
                        help="list every capacity the set exceeds and the table counts")
    args = parser.parse_args()

    geometry = config.by_name(args.config)
    signatures, port_ranges = compiler.read_signature_file(args.signatures)
    if args.census:
        exceeded, stats = compiler.census(signatures, geometry)
        for name, detail in exceeded:
            print(f"exceeds {name}: {detail}")
        print(" ".join(f"{k}={v}" for k, v in stats.items()))
        return 1 if exceeded else 0
    if not args.output:
        parser.error("an output file is needed")
    try:
        tables = compiler.compile_tables(signatures, port_ranges, geometry, args.seed)
    except CapacityError as error:
        print(f"rejected, capacity {error}", file=sys.stderr)
        return 2
    data = image.write_image(tables, args.serial)
    if args.bad:
        data = image.bad_image(data, args.bad, geometry)
    Path(args.output).write_bytes(data)
    print(f"{args.output}: {len(data)} bytes, {len(signatures)} signatures, {args.config}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
