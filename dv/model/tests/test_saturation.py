"""Saturation flag of the candidate record: set by a bright pulse, clear in ordinary traffic."""

import numpy as np

from mfb_model import Build, decode_candidate
from mfb_model.datapath import NORM_MAX, NORM_MIN, LevelLookback, find_peaks, saturated_windows, slot_index
from mfb_model.records import decode_trigger

from helpers import noise_series, push_block, started_model, to_samples, with_pulse


def test_saturated_windows():
    history = np.zeros(3, dtype=np.int64)
    normalized = np.array([0, NORM_MAX, 0, 0, 0, 0, NORM_MIN + 1, NORM_MIN], dtype=np.int64)
    expected = [False, True, True, True, True, False, False, True]
    assert list(saturated_windows(normalized, history)) == expected

    # A rail in the history reaches the first taps - 1 windows
    history = np.array([NORM_MIN, 5, 5], dtype=np.int64)
    assert list(saturated_windows(np.zeros(4, dtype=np.int64), history)) == [True, False, False, False]


def peak_outputs(build, length, position):
    """Outputs with one peak of template 0 at position."""
    outputs = np.zeros((build.templates, length), dtype=np.int64)
    outputs[0, position - 1:position + 2] = (3000, 5000, 3000)
    return outputs


def test_peak_flag_uses_three_windows_and_the_look_back():
    build = Build.small()
    length = build.block
    slots = slot_index(build)
    gd = [0] * build.templates

    # Only W[n-1], W[n] and W[n+1] count
    for marked, expected in ((39, False), (40, True), (41, True), (42, True), (43, False)):
        saturated = np.zeros(length, dtype=bool)
        saturated[marked] = True
        peaks, _ = find_peaks(build, 0, peak_outputs(build, length, 41), LevelLookback(), False, False, 100, gd, slots,
                              saturated)
        assert [peak.saturated for peak in peaks] == [expected], marked

    # A peak on the last sample is confirmed by the next block with W of its own samples from the look-back
    saturated = np.zeros(length, dtype=bool)
    saturated[length - 2] = True
    outputs = peak_outputs(build, length + 1, length - 1)[:, :length]
    peaks, lookback = find_peaks(build, 0, outputs, LevelLookback(), False, False, 100, gd, slots, saturated)
    assert peaks == [] and list(lookback.tail_saturated) == [True, False]
    later = np.zeros((build.templates, length), dtype=np.int64)
    later[0, 0] = 3000
    peaks, after = find_peaks(build, 0, later, lookback, True, False, 100, gd, slots, np.zeros(length, dtype=bool))
    assert [(peak.offset, peak.saturated) for peak in peaks] == [(-1, True)]
    assert list(after.tail_saturated) == [False, False]

    # A restart forgets it
    peaks, _ = find_peaks(build, 0, later, lookback, False, False, 100, gd, slots, np.zeros(length, dtype=bool))
    assert peaks == []


def run_pulses(build, pulses, seed):
    """One trial over five blocks with the given (arrival, snr) pulses, width 0 at level 1."""
    model = started_model(build, trace=True, ACTIVE=1 | 1 << 16)
    rng = np.random.default_rng(seed)
    values = noise_series(rng, build, 5)
    for arrival, snr in pulses:
        values = with_pulse(values, arrival, snr, 0, 0, 1)
    samples = to_samples(values)
    for block in range(5):
        push_block(model, 0, 0, 4096 + block * build.block, samples[block * build.block:(block + 1) * build.block])
    model.flush()
    return model


def nearest(model, arrival):
    candidates = [decode_candidate(record) for record in model.candidates()]
    return min(candidates, key=lambda candidate: abs(candidate["toa"] / 16.0 - 4096 - arrival))


def test_bright_pulse_is_flagged():
    build = Build.small()
    model = run_pulses(build, [(2 * build.block + 100.3, 400.0), (3 * build.block + 120.0, 30.0)], 5)
    bright = nearest(model, 2 * build.block + 100.3)
    ordinary = nearest(model, 3 * build.block + 120.0)
    assert bright["saturated"] == 1 and bright["snr"] > 100 * 256
    assert ordinary["saturated"] == 0

    # Every traced peak whose window reached a rail is flagged, and no other
    for entry in model.trace:
        for peak, member in entry["peaks"]:
            assert member.saturated == peak.saturated
    flagged = [peak for entry in model.trace for peak, _ in entry["peaks"] if peak.saturated]
    assert flagged, "the bright pulse left no saturated peak"

    # The flag is in word 1, so triggers carry it too
    records = [record for record in model.candidates() if decode_candidate(record)["saturated"]]
    assert decode_trigger(records[0] & ((1 << 64) - 1), (records[0] >> 64) & ((1 << 64) - 1))["saturated"] == 1


def test_ordinary_traffic_is_not_flagged():
    build = Build.small()
    pulses = [(build.block + 50.0 + 90.0 * number, 12.0 + 9.0 * number) for number in range(10)]
    model = run_pulses(build, pulses, 6)
    assert model.candidates()
    assert not any(decode_candidate(record)["saturated"] for record in model.candidates())
