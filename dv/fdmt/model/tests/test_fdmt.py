"""The model's FDMT against a direct sum along every trial's path."""

import numpy as np
import pytest

from mfb_fdmt_model import FdmtBuild, dedisperse_block, make_plan, operand_misses, stage1, trial_path
from mfb_fdmt_model.reference import float_path


def path_sum(spectra, path, block):
    """Direct sum of the path's samples for band-top times 0..block-1, one sample at a time."""
    out = [0] * block
    for c, (first, last) in path.items():
        row = spectra[c]
        for t in range(block):
            for q in range(first, last + 1):
                out[t] += int(row[t + q])
    return out


def check_block(build, top, trials, seed):
    plan = make_plan(build.channels, build.trials, build.levels, build.block, top)
    rng = np.random.default_rng(seed)
    spectra = rng.integers(0, 256, (build.channels, build.block + build.trials - 1))
    _, sums, _, errors = dedisperse_block(plan, spectra, build.trials, build.cache_beats)
    assert not errors.any()
    for d in trials:
        assert list(sums[d]) == path_sum(spectra, trial_path(plan, d), build.block), f"F {top}, trial {d}"
    return plan


@pytest.mark.parametrize("top_factor", [2, 3, 10, 100])
def test_small_blocks_equal_path_sums(top_factor):
    build = FdmtBuild.small()
    check_block(build, top_factor * build.channels, range(build.trials), top_factor)


@pytest.mark.parametrize("top_factor", [2, 100])
def test_large_blocks_equal_path_sums(top_factor):
    build = FdmtBuild.large()
    plan = make_plan(build.channels, build.trials, build.levels, build.block, top_factor * build.channels)
    rng = np.random.default_rng(top_factor)
    spectra = rng.integers(0, 256, (build.channels, build.block + build.trials - 1))
    _, sums, _, errors = dedisperse_block(plan, spectra, build.trials, build.cache_beats)
    assert not errors.any()
    for d in (0, 1, 2, 511, 512, 777, 1022, 1023):
        expected = np.zeros(build.block, dtype=np.int64)
        for c, (first, last) in trial_path(plan, d).items():
            for q in range(first, last + 1):
                expected += spectra[c, q:q + build.block]
        assert np.array_equal(sums[d], expected), f"trial {d}"


@pytest.mark.parametrize("name", ["small", "large"])
def test_paths_follow_the_dispersion_curve(name):
    build = FdmtBuild.named(name)
    for top in (build.f_min, 7 * build.channels, build.f_max):
        plan = make_plan(build.channels, build.trials, build.levels, build.block, top)
        for d in range(0, build.trials, max(1, build.trials // 32)):
            path = trial_path(plan, d)
            assert sorted(path) == list(range(build.channels))
            first, last = float_path(top, build.channels, d)
            worst = max(max(abs(path[c][0] - first[c]), abs(path[c][1] - last[c])) for c in path)
            assert worst <= 2, f"F {top}, trial {d}: {worst} samples off the curve"


def test_plan_errors_read_as_zero():
    build = FdmtBuild.small()
    plan = make_plan(build.channels, build.trials, build.levels, build.block, build.f_min)

    # a level-2 sub-band with a row count one short makes level 3 read past it
    plan.rows[2][5] -= 1
    misses = operand_misses(plan)
    assert misses > 0
    rng = np.random.default_rng(3)
    spectra = rng.integers(0, 256, (build.channels, build.block + build.trials - 1))
    _, _, errors = stage1(plan, spectra)
    assert errors == misses
    _, sums, _, _ = dedisperse_block(plan, spectra, build.trials, build.cache_beats)
    for d in range(build.trials):
        assert list(sums[d]) == path_sum(spectra, trial_path(plan, d), build.block)


def test_stage2_row_outside_count_reads_zero():
    build = FdmtBuild.small()
    plan = make_plan(build.channels, build.trials, build.levels, build.block, build.f_min)
    top_rows = plan.rows[build.levels]
    s = max(range(build.subbands), key=lambda sub: top_rows[sub])
    top_rows[s] -= 1
    rng = np.random.default_rng(4)
    spectra = rng.integers(0, 256, (build.channels, build.block + build.trials - 1))
    _, sums, _, errors = dedisperse_block(plan, spectra, build.trials, build.cache_beats)
    short = [d for d in range(build.trials) if plan.trial_row(s, d) >= top_rows[s]]
    assert short and errors.sum() == build.block * len(short)
    for d in range(build.trials):
        assert list(sums[d]) == path_sum(spectra, trial_path(plan, d), build.block)
