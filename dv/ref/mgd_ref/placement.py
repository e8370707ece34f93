"""Placement of live flows in the flow index: two banks of rows, a stash, no relocation.

Each flow hashes to one row in each bank. It takes a free entry in the emptier row (the
first bank on a tie), goes to the stash when both rows are full, and displaces an idle
flow of its rows when the stash is full too. No entry ever moves. The two seeded hashes
are drawn as independent uniform rows, which is what a keyed hash gives a flow set that
does not know the seeds.
"""

import argparse
import sys
from dataclasses import dataclass

import numpy as np

ROWS = 131_072
WAYS = 8
STASH = 64
LIVE_FLOWS = 1_000_000


@dataclass
class Placement:
    flows: int
    seed: int
    both_full: int
    stash_peak: int
    displaced: int
    full_rows: int
    fullest_row: int


def place_flows(flows=LIVE_FLOWS, seed=1, rows=ROWS, ways=WAYS, stash=STASH):
    """Insert flows one at a time into an empty index and count what overflows."""
    rng = np.random.default_rng(seed)
    left = rng.integers(0, rows, flows).tolist()
    right = rng.integers(0, rows, flows).tolist()
    fill = [[0] * rows, [0] * rows]
    first, second = fill
    in_stash = 0
    both_full = 0
    displaced = 0
    peak = 0
    for row_left, row_right in zip(left, right):
        used_left = first[row_left]
        used_right = second[row_right]
        if used_left <= used_right and used_left < ways:
            first[row_left] = used_left + 1
        elif used_right < ways:
            second[row_right] = used_right + 1
        else:
            both_full += 1
            if in_stash < stash:
                in_stash += 1
                peak = max(peak, in_stash)
            else:
                displaced += 1
    full_rows = first.count(ways) + second.count(ways)
    return Placement(flows, seed, both_full, peak, displaced, full_rows, max(max(first), max(second)))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--flows", type=int, default=LIVE_FLOWS)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4, 5])
    parser.add_argument("--rows", type=int, default=ROWS)
    args = parser.parse_args()

    print(f"{'seed':>4} {'flows':>9} {'both rows full':>15} {'stash peak':>11} "
          f"{'displaced':>10} {'full rows':>10} {'fullest row':>12}")
    worst = 0
    for seed in args.seeds:
        result = place_flows(args.flows, seed, args.rows)
        worst = max(worst, result.displaced)
        print(f"{seed:>4} {result.flows:>9} {result.both_full:>15} {result.stash_peak:>11} "
              f"{result.displaced:>10} {result.full_rows:>10} {result.fullest_row:>12}")
    return 1 if worst else 0


if __name__ == "__main__":
    sys.exit(main())
