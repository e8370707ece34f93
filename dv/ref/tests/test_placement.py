"""Flow index placement at one million live flows, and the overflow counts."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mgd_ref.placement import LIVE_FLOWS, STASH, WAYS, place_flows  # noqa: E402


def test_one_million_flows_need_no_displacement():
    for seed in (1, 2, 3, 4):
        result = place_flows(LIVE_FLOWS, seed)
        print(f"seed {seed}: stash peak {result.stash_peak}, displaced {result.displaced}, "
              f"fullest row {result.fullest_row}")
        assert result.displaced == 0
        assert result.stash_peak <= STASH
        assert result.fullest_row <= WAYS


def test_overfull_index_fills_the_stash_then_displaces():
    # 2 x 64 rows of 8 hold 1,024 entries, so 1,200 flows must overflow. A flow overflows
    # when its own two rows are full, so a few other rows can stay short of full.
    result = place_flows(1200, seed=7, rows=64)
    assert result.both_full >= 1200 - 1024
    assert result.stash_peak == STASH
    assert result.displaced == result.both_full - STASH


def test_emptier_row_first():
    # With one row per bank the flows alternate banks, the first bank on a tie
    result = place_flows(16, seed=3, rows=1)
    assert result.full_rows == 2 and result.both_full == 0
    result = place_flows(17, seed=3, rows=1)
    assert result.both_full == 1 and result.stash_peak == 1 and result.displaced == 0
