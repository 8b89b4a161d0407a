"""Self-checks of the model's slot order, normalizer, filter bank and peak arithmetic."""

from fractions import Fraction
import math

import numpy as np
import pytest

from mfb_model import Build
from mfb_model.datapath import (SHADOW_NONE, LevelLookback, Stats, decimate, effective_coefficients, filter_level,
                                find_peaks, level_statistics, slot_index,
                                rounded_ratio, scale_level, slot_order, strided_positions, tau_choice, tau_class,
                                toa_of, update_stats, vertex_value)

BUILDS = [Build.small(), Build.large()]


@pytest.mark.parametrize("build,count", [(Build.small(), 480), (Build.large(), 2016)])
def test_slot_count(build, count):
    order = slot_order(build)
    assert len(order) == count
    assert len(set(order)) == count


@pytest.mark.parametrize("build", BUILDS)
def test_slot_post_order(build):
    seen = set()
    for level, position in slot_order(build):
        if level:
            assert (level - 1, 2 * position) in seen
            assert (level - 1, 2 * position + 1) in seen
        seen.add((level, position))
    assert slot_order(build)[-1] == (build.levels - 1, (build.block >> (build.levels - 1)) - 1)


def test_decimation_sums():
    rng = np.random.default_rng(10)
    raw = rng.integers(-32768, 32768, 256)
    pad = np.zeros(256, dtype=bool)
    pad[200:] = True
    values, padding = decimate(raw, pad, 4)
    for level in range(4):
        width = 1 << level
        for position in range(256 >> level):
            chunk = slice(position * width, (position + 1) * width)
            assert values[level][position] == raw[chunk].sum()
            assert padding[level][position] == pad[chunk].any()


def numpy_statistics(strided_q4):
    median = math.floor(np.median(strided_q4))
    mad = math.floor(np.median(np.abs(np.array(strided_q4) - median)))
    return median, (mad * 1518) >> 10


@pytest.mark.parametrize("seed", range(20))
def test_median_mad_against_numpy(seed):
    rng = np.random.default_rng(seed)
    samples = rng.integers(-40000, 40000, 128)
    median, sigma = level_statistics(samples, Stats(), seed=True, clip_k=3)
    strided = [int(samples[position]) << 4 for position in strided_positions(128)]
    assert (median, sigma) == numpy_statistics(strided)


def test_clipping_limits_outliers():
    samples = np.zeros(32, dtype=np.int64)
    samples[:4] = 1000
    stats = Stats(baseline=0, sigma=160, recip=(1 << 24) // 160)
    # Four samples far above hi are clipped to B + k*S before the sort
    strided = [min(int(value) << 4, 3 * 160) for value in samples]
    assert level_statistics(samples, stats, seed=False, clip_k=3) == numpy_statistics(strided)


def test_clipping_skipped_for_a_baseline_step():
    samples = np.full(32, 500, dtype=np.int64)
    samples[:10] = 0
    stats = Stats(baseline=0, sigma=16, recip=(1 << 24) // 16)
    # 22 samples above hi exceed the limit of 16, so the step is followed unclipped
    strided = [int(value) << 4 for value in samples]
    assert level_statistics(samples, stats, seed=False, clip_k=3) == numpy_statistics(strided)


def test_stat_update_rules():
    samples = np.arange(64, dtype=np.int64) * 3
    stats = Stats(baseline=100, sigma=400, recip=(1 << 24) // 400)
    median, sigma = level_statistics(samples, stats, seed=False, clip_k=3)
    updated = update_stats(samples, stats, seed=False, short=False, clip_k=3, shift=2, floor=16)
    assert updated.baseline == 100 + ((median - 100) >> 2)
    assert updated.sigma == max(400 + ((sigma - 400) >> 2), 16)
    assert updated.recip == (1 << 24) // updated.sigma

    seeded = update_stats(np.full(64, 7, dtype=np.int64), stats, seed=True, short=False, clip_k=3, shift=2,
                          floor=0)
    assert (seeded.baseline, seeded.sigma, seeded.recip) == (112, 1, 1 << 24)

    kept = update_stats(samples, stats, seed=False, short=True, clip_k=3, shift=2, floor=16)
    assert (kept.baseline, kept.sigma, kept.recip) == (100, 400, stats.recip)
    short_seed = update_stats(samples, stats, seed=True, short=True, clip_k=3, shift=2, floor=20)
    assert (short_seed.baseline, short_seed.sigma, short_seed.recip) == (0, 20, (1 << 24) // 20)


def test_scaling_against_exact_arithmetic():
    rng = np.random.default_rng(4)
    samples = rng.integers(-(1 << 18), 1 << 18, 64)
    padding = np.zeros(64, dtype=bool)
    padding[60:] = True
    stats = Stats(baseline=-12345, sigma=77, recip=(1 << 24) // 77)
    scaled = scale_level(samples, padding, stats, seed=False)
    for value, pad, result in zip(samples, padding, scaled):
        exact = math.floor(Fraction((int(value) * 16 + 12345) * stats.recip, 1 << 16))
        expected = 0 if pad else max(-32768, min(32767, exact))
        assert result == expected
    assert not scale_level(samples, padding, stats, seed=True).any()


@pytest.mark.parametrize("build", BUILDS)
def test_folding(build):
    rng = np.random.default_rng(2)
    raw = rng.integers(0, 1 << 12, (build.templates, build.taps))
    folded = effective_coefficients(raw, build)
    taps = build.taps
    for template in range(build.templates):
        signed = [value - 4096 if value >= 2048 else value for value in raw[template]]
        if template < 2:
            centre = taps // 2 - 1
            for distance in range(1, centre + 1):
                assert folded[template][centre + distance] == folded[template][centre - distance]
            assert folded[template][taps - 1] == 0
            assert list(folded[template][:taps // 2]) == signed[:taps // 2]
        else:
            assert list(folded[template]) == signed


def test_filter_against_direct_sum_across_blocks():
    build = Build.small()
    rng = np.random.default_rng(8)
    coefficients = rng.integers(-2048, 2048, (build.templates, build.taps))
    stream = rng.integers(-32768, 32768, 3 * 64)
    history = np.zeros(build.taps - 1, dtype=np.int64)
    outputs = []
    for block in range(3):
        result, history = filter_level(stream[block * 64:(block + 1) * 64], history, coefficients)
        outputs.append(result)
    outputs = np.concatenate(outputs, axis=1)
    for template in range(build.templates):
        for time in range(len(stream)):
            total = sum(int(coefficients[template][tap]) * int(stream[time - tap])
                        for tap in range(build.taps) if time - tap >= 0)
            assert outputs[template][time] == max(-(1 << 19), min((1 << 19) - 1, total >> 11))


@pytest.mark.parametrize("scale", [32, 16])
def test_fraction_rounding_against_fractions(scale):
    rng = np.random.default_rng(scale)
    for _ in range(3000):
        before, after = (int(value) for value in rng.integers(-5000, 5000, 2))
        peak = max(before, after) + int(rng.integers(0, 3000))
        numerator = after - before
        denominator = 2 * (2 * peak - before - after)
        got = rounded_ratio(numerator, denominator, scale)
        if denominator == 0:
            assert got == 0
            continue
        magnitude = math.floor(Fraction(scale // 2 * abs(numerator), denominator) + Fraction(1, 2))
        assert got == (-magnitude if numerator < 0 else magnitude)
        assert abs(got) <= scale // 4


@pytest.mark.parametrize("level", range(6))
def test_toa_identity(level):
    rng = np.random.default_rng(level)
    for _ in range(200):
        index = int(rng.integers(0, 1 << 62)) * 4 + int(rng.integers(0, 4))
        offset = int(rng.integers(-1, 1024 >> level))
        frac = int(rng.integers(-8, 9))
        gd = int(rng.integers(0, 512))
        toa = toa_of(index, level, offset, frac, gd)
        scale = 1 << level
        centre = Fraction(index) + (offset + Fraction(frac, 16)) * scale - Fraction(gd, 16) * scale \
            + Fraction(scale - 1, 2)
        assert Fraction(toa, 16) == centre % (1 << 64)


def test_toa_wraps_at_68_bits():
    assert toa_of((1 << 64) - 1, 0, 1, 0, 0) == 0
    assert toa_of(0, 0, 0, 0, 1) == (1 << 68) - 1


def nearest_sixteenth(value):
    magnitude = math.floor(abs(value) * 16 + Fraction(1, 2))
    return -magnitude if value < 0 else magnitude


def parabola_at(before, peak, after, x):
    """Lagrange parabola through (-1, before), (0, peak), (1, after) at x."""
    return (before * x * (x - 1) / 2) - (peak * (x + 1) * (x - 1)) + (after * (x + 1) * x / 2)


def expected_vertex_value(before, peak, after):
    curvature = 2 * peak - before - after
    offset = 0
    if curvature > 0:
        offset = max(-16, min(16, nearest_sixteenth(Fraction(after - before, 2 * curvature))))
    return parabola_at(before, peak, after, Fraction(offset, 16)) * 512


def test_vertex_value_is_the_parabola_at_the_rounded_vertex():
    rng = np.random.default_rng(11)
    limit = 1 << 19
    cases = [(0, 0, 0), (5, 5, 5), (-limit, limit - 1, -limit), (limit - 1, -limit, limit - 1),
             (0, 100, 99), (99, 100, 0), (-3, 10, 4)]
    cases += [tuple(int(value) for value in rng.integers(-limit, limit, 3)) for _ in range(2000)]
    cases += [tuple(int(value) for value in rng.integers(-300, 3000, 3)) for _ in range(2000)]
    for before, peak, after in cases:
        got = vertex_value(before, peak, after)
        assert got == expected_vertex_value(before, peak, after), (before, peak, after)
        assert -(1 << 31) <= got < (1 << 31)


def expected_tau(build, level, window):
    values = [expected_vertex_value(*row) for row in window]
    best = max(values)
    template = values.index(best)
    state = template >> 1
    if state == 0:
        return 0, 0
    tau8 = 8 * (level + build.tau_log2(state))
    if state == build.interior_state:
        narrow, wide = values[template - 2], values[template + 2]
        curvature = 2 * best - narrow - wide
        if curvature:
            step = Fraction(wide - narrow, 2 * curvature) * 8
            magnitude = math.floor(abs(step) + Fraction(1, 2))
            tau8 += -magnitude if step < 0 else magnitude
    return state, tau8


@pytest.mark.parametrize("build", BUILDS, ids=lambda build: build.name)
def test_tau_choice(build):
    rng = np.random.default_rng(6)
    refined = set()
    for _ in range(600):
        level = int(rng.integers(0, build.levels))
        window = [[int(value) for value in rng.integers(-500, 4000, 3)] for _ in range(build.templates)]
        state, tau8 = tau_choice(build, level, np.array(window))
        assert (state, tau8) == expected_tau(build, level, window)
        if state == build.interior_state:
            refined.add(tau8 % 8)
        if state:
            assert abs(tau8 - 8 * (level + build.tau_log2(state))) <= 4
    if build.interior_state is not None:
        assert len(refined) > 4, sorted(refined)


def test_tau_choice_uses_vertex_values():
    # Template 4 has the larger output at n, but template 2 peaks higher just after n
    build = Build.large()
    window = np.zeros((8, 3), dtype=np.int64)
    window[2] = (0, 100, 99)
    window[4] = (60, 101, 60)
    assert tau_choice(build, 2, window) == (1, 16)
    window[4] = (60, 120, 60)
    state, tau8 = tau_choice(build, 2, window)
    assert state == 2 and 8 * 3 - 4 <= tau8 < 8 * 3
    window[:] = 0
    window[1] = (10, 30, 10)
    assert tau_choice(build, 0, window) == (0, 0)


def test_tau_class():
    large = Build.large()
    expected = {0: (0, 2, 2, 1), 1: (0, 1, 2, 1), 3: (0, 1, 2, 1), 5: (0, 1, 2, 2)}
    for level, classes in expected.items():
        assert tuple(tau_class(large, level, state) for state in range(4)) == classes, level
    small = Build.small()
    for level in range(small.levels):
        assert (tau_class(small, level, 0), tau_class(small, level, 1)) == (0, 1)


def two_peaks(build, length, first, second, first_snr, second_snr):
    """Outputs with an unscattered peak at sample first and a tau-1 peak at sample second."""
    outputs = np.zeros((build.templates, length), dtype=np.int64)
    for position, template, snr in ((first, 0, first_snr), (second, 2, second_snr)):
        outputs[template, position - 1:position + 2] = (snr // 2, snr, snr // 2)
    return outputs


@pytest.mark.parametrize("build", BUILDS, ids=lambda build: build.name)
def test_shadowed_second_maximum(build):
    slots = slot_index(build)
    length = build.block
    gd = [0] * build.templates
    window = build.taps // 2
    cases = [(40, 40 + window, 5000, 4000, 0), (40, 40 + window, 5000, 5000, 0),
             (40, 40 + window, 5000, 5001, 1), (40, 41 + window, 5000, 4000, 1)]
    for first, second, first_snr, second_snr, state in cases:
        outputs = two_peaks(build, length, first, second, first_snr, second_snr)
        peaks, _ = find_peaks(build, 0, outputs, LevelLookback(), False, False, 100, gd, slots)
        assert [(peak.offset, peak.template, peak.tau_state) for peak in peaks] == \
            [(first, 0, 0), (second, 2, state)], (first, second, first_snr, second_snr)
        if state == 0:
            assert peaks[1].tau8 == 0


@pytest.mark.parametrize("build", BUILDS, ids=lambda build: build.name)
def test_shadow_carries_across_blocks_and_restarts(build):
    slots = slot_index(build)
    length = build.block
    gd = [0] * build.templates
    window = build.taps // 2
    first = length - 4
    outputs = two_peaks(build, length, first, 2, 5000, 1)
    outputs[2] = 0
    peaks, lookback = find_peaks(build, 0, outputs, LevelLookback(), False, False, 100, gd, slots)
    assert [(peak.offset, peak.tau_state) for peak in peaks] == [(first, 0)]
    assert (lookback.shadow_snr, lookback.shadow_age) == (5000, 3)

    # The tau-1 peak comes window samples after the unscattered one, in the next block
    second = window - 4
    later = two_peaks(build, length, 200, second, 1, 4000)
    later[0] = 0
    peaks, after = find_peaks(build, 0, later, lookback, True, False, 100, gd, slots)
    assert [(peak.offset, peak.tau_state) for peak in peaks] == [(second, 0)]
    assert after.shadow_age == SHADOW_NONE and after.shadow_snr == 0

    # A restart forgets it
    peaks, _ = find_peaks(build, 0, later, lookback, False, False, 100, gd, slots)
    assert [(peak.offset, peak.tau_state) for peak in peaks] == [(second, 1)]
