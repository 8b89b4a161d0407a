"""Peaks, fractions and ToA of the model against a direct reading of the selected values."""

from fractions import Fraction
import math

import numpy as np

from mfb_model import ADDRESS, Build, decode_candidate
from mfb_model.datapath import slot_index

from helpers import noise_series, push_block, started_model, to_samples, with_pulse


def rounded(numerator, denominator, half_units):
    if denominator == 0:
        return 0
    magnitude = math.floor(Fraction(half_units * abs(numerator), denominator) + Fraction(1, 2))
    return -magnitude if numerator < 0 else magnitude


def expected_peaks(model, blocks, detect):
    """(block, slot, level, toa, snr, template) of every peak, from the traced filter outputs."""
    build = model.build
    slots = slot_index(build)
    gd = model.group_delays[model.bank]
    found = []
    for level in range(build.levels):
        length = build.block >> level
        # Block 0 is the seed and block 1 restarts the run, so the run is blocks 1 onwards
        outputs = np.concatenate([trace["outputs"][level] for trace in blocks[1:]], axis=1)
        best = outputs.max(axis=0)
        for n in range(1, outputs.shape[1] - 1):
            if not (best[n - 1] < best[n] >= best[n + 1] and best[n] > detect):
                continue
            template = int(np.argmax(outputs[:, n]))
            a, b, c = (int(value) for value in outputs[template, n - 1:n + 2])
            frac = rounded(c - a, 2 * (2 * b - a - c), 16)
            confirm = n + 1
            block = 1 + confirm // length
            offset = n - (block - 1) * length
            index = blocks[block]["index"]
            toa = (index * 16 + (16 * offset + frac) * (1 << level) - gd[template] * (1 << level)
                   + 8 * ((1 << level) - 1)) % (1 << 68)
            found.append((block, slots[(level, confirm % length)], level, toa, b, template))
    return sorted(found)


def test_peaks_match_direct_reading():
    build = Build.small()
    detect = 3 * 256
    model = started_model(build, trace=True, DET1=detect, ACTIVE=1 | 1 << 16)
    rng = np.random.default_rng(21)
    values = noise_series(rng, build, 5)
    for arrival in (300.2, 511.0, 767.6, 900.0):
        values = with_pulse(values, arrival, 20, 1, 0, 2)
    samples = to_samples(values)
    for block in range(5):
        push_block(model, 0, 0, 5000 + block * build.block, samples[block * build.block:(block + 1) * build.block])

    expected = expected_peaks(model, model.trace, detect)
    seen = []
    for block, trace in enumerate(model.trace):
        for peak, member in trace["peaks"]:
            seen.append((block, peak.slot, peak.level, member.toa, member.snr, member.template))
    assert len(expected) > 20
    assert seen == expected
    assert model.counters["CNT_CAND"] == len(expected)


def test_isolated_pulse_time_of_arrival():
    build = Build.small()
    model = started_model(build, ACTIVE=1 | 1 << 16)
    rng = np.random.default_rng(5)
    values = noise_series(rng, build, 4, sigma=10.0)
    arrival = 2 * build.block + 97.3
    values = with_pulse(values, arrival, 60, 0, 0, 1, sigma=10.0)
    samples = to_samples(values)
    for block in range(4):
        push_block(model, 0, 0, block * build.block, samples[block * build.block:(block + 1) * build.block])
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    records = [decode_candidate(record) for record in model.candidates()]
    assert records, "the pulse produced no cluster"
    best = max(records, key=lambda record: record["snr"])
    assert abs(best["toa"] / 16 - arrival) <= 0.25 * (1 << best["level"])


def test_gap_clears_history_and_keeps_statistics():
    from mfb_model.datapath import decimate, effective_coefficients, filter_level, update_stats

    build = Build.small()
    model = started_model(build, trace=True, ACTIVE=1 | 1 << 16, DET1=2 * 256)
    rng = np.random.default_rng(9)
    samples = to_samples(noise_series(rng, build, 4, sigma=30.0))
    indices = [0, 256, 512 + 64, 768 + 64]
    for block, index in enumerate(indices):
        push_block(model, 0, 0, index, samples[block * build.block:(block + 1) * build.block])
    gap = model.trace[2]
    assert gap["verdict"] == "gap" and model.counters["CNT_GAP"] == 1
    previous, _ = decimate(samples[256:512], np.zeros(256, dtype=bool), build.levels)
    coefficients = effective_coefficients(model.coefficients[model.bank], build)
    for level in range(build.levels):
        fresh, _ = filter_level(gap["normalized"][level], np.zeros(build.taps - 1, dtype=np.int64), coefficients)
        assert np.array_equal(fresh, gap["outputs"][level])
        # Scaled by the statistics the previous block left, not reseeded
        expected = update_stats(previous[level], model.trace[1]["stats"][level], seed=False, short=False,
                                clip_k=3, shift=3, floor=16)
        assert gap["stats"][level] == expected
        assert gap["normalized"][level].any()
    # No peak of the gap block sits at offset -1 or 0 (the run restarts)
    assert all(peak.offset >= 1 for peak, _ in gap["peaks"])
    assert all(member.gap for _, member in gap["peaks"])
    assert not any(member.gap for _, member in model.trace[3]["peaks"])


def test_large_build_scattered_pulse_refines_tau():
    build = Build.large()
    model = started_model(build, ACTIVE=1 | 1 << 16)
    rng = np.random.default_rng(0)
    arrival = 2 * build.block + 300.0
    values = with_pulse(noise_series(rng, build, 4, sigma=10.0), arrival, 60, 0, 2, 1, sigma=10.0)
    samples = to_samples(values)
    for block in range(4):
        push_block(model, 0, 0, block * build.block, samples[block * build.block:(block + 1) * build.block])
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    best = max((decode_candidate(record) for record in model.candidates()), key=lambda record: record["snr"])
    # Tau of 2 level samples at level 1 is 4 raw samples, so log2 is 2 and tau8 is near 16
    assert best["tau_state"] == 2 and best["level"] == 1
    assert 12 <= best["tau8"] <= 20 and best["tau8"] != 16
    assert abs(best["toa"] / 16 - arrival) < 4
