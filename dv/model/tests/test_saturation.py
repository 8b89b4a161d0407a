"""Saturation flag of the candidate record: set by a bright pulse, clear in ordinary traffic."""

import numpy as np
import pytest

from mfb_model import Build, decode_candidate, make_templates
from mfb_model.datapath import NORM_MAX, NORM_MIN, LevelLookback, find_peaks, saturated_windows, slot_index
from mfb_model.records import decode_trigger
from mfb_model.templates import level_sums, pulse

from helpers import noise_series, push_block, started_model, to_samples, with_pulse
from test_tau_study import SATURATION_EDGE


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


def rail_edges(build, shapes, template, level, phases=32):
    """Lowest injected and reported S/N over the phases at which a noise-free pulse reaches a rail, and where.

    The reported S/N is the largest float output of any template on any level, as the cluster's best member gives it.
    """
    width, state = template & 1, template >> 1
    scale = 1 << level
    rail = NORM_MAX / 256.0
    injected_edge, reported_edge, reached = np.inf, np.inf, None
    for phase in np.arange(phases) / phases:
        arrival = 4096 + (scale - 1) / 2.0 + phase * scale
        clean = pulse(16384, arrival, 1.0, width, build.taus[state], level, 1.0)
        normalized = [level_sums(clean, other) / np.sqrt(1 << other) for other in range(build.levels)]
        peaks = [np.abs(values).max() for values in normalized]
        best = max(np.convolve(values, shape).max() for values in normalized for shape in shapes)
        edge = rail / max(peaks)
        if edge < injected_edge:
            injected_edge, reached = edge, int(np.argmax(peaks))
        reported_edge = min(reported_edge, edge * best)
    return injected_edge, reported_edge, reached


@pytest.mark.parametrize("build", [Build.large(), Build.small()], ids=lambda build: build.name)
def test_saturation_edges(build, capsys):
    shapes = make_templates(build).shapes
    rows = [[rail_edges(build, shapes, template, level) for level in range(build.levels)]
            for template in range(build.templates)]

    with capsys.disabled():
        print(f"\n{build.name} build, noise-free S/N at which a pulse first reaches a rail on any level, injected "
              "(reported, the largest output of any template and level),\n  and the level that reaches the rail, "
              "worst of 32 phases")
        print("  template" + "".join(f" {'level ' + str(level):>22}" for level in range(build.levels)))
        for template, edges in enumerate(rows):
            print(f"  {template:>8}" + "".join(f" {injected:7.1f} ({reported:6.1f}) at {other}"
                                              for injected, reported, other in edges))

    # The edges that the specification gives, 128 injected and 125 reported for template 0 one level above its own
    lowest = min(injected for edges in rows for injected, _, _ in edges)
    assert round(lowest, 1) == 128.0, f"a noise-free pulse reaches a rail at injected S/N {lowest:.1f}"
    lowest = min(reported for edges in rows for _, reported, _ in edges)
    assert lowest >= 125.0, f"a noise-free pulse reaches a rail at reported S/N {lowest:.1f}"
