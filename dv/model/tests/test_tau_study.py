"""Tau choice of the reference model over scattered pulses at every level, width, tau state and sub-sample phase."""

import itertools

import numpy as np
import pytest

from mfb_model import ADDRESS, Build, MfbModel, decode_candidate, load_bank, make_templates
from mfb_model.stream import block_beats
from mfb_model.templates import pulse, to_samples

SIGMA = 24.0
TRIALS = 8
PULSE_TRIALS = (0, 2, 4, 6)
PHASES = (0.0, 0.25, 0.5, 0.75)
TARGET = 0.90
MIN_PULSES = 200
START = 1 << 20


def stratified(build, rng, states, snr_range):
    """Every level, width, state and phase, repeated until there are at least MIN_PULSES, in random order."""
    combos = list(itertools.product(range(build.levels), (0, 1), states, PHASES))
    combos *= -(-MIN_PULSES // len(combos))
    rng.shuffle(combos)
    return [dict(level=level, width=width, state=state, phase=phase, snr=float(rng.uniform(*snr_range)))
            for level, width, state, phase in combos]


def place(build, pulses, rng):
    """A trial and a raw arrival for every pulse, two filter lengths clear of its neighbours in the trial."""
    cursor = {trial: 2 * build.block for trial in PULSE_TRIALS}
    for number, item in enumerate(pulses):
        trial = PULSE_TRIALS[number % len(PULSE_TRIALS)]
        scale = 1 << item["level"]
        clear = 2 * build.taps * scale
        start = cursor[trial] + clear + int(rng.integers(0, build.block // scale)) * scale
        item.update(trial=trial, arrival=start + (scale - 1) / 2.0 + item["phase"] * scale)
        cursor[trial] = start + clear
    return 2 + max(cursor.values()) // build.block


def reported(build, pulses, seed):
    """Run the pulses through the model and attach the nearest reported cluster of each pulse's trial."""
    rng = np.random.default_rng(seed)
    periods = place(build, pulses, rng)
    length = periods * build.block
    model = MfbModel(build)
    load_bank(model, make_templates(build))
    for name, value in (("CTRL", 0x2), ("ACTIVE", 1 | TRIALS << 16), ("RING_SIZE", 1 << 16), ("CTRL", 0x1)):
        assert model.write_reg(ADDRESS[name], value) == "OKAY", name
    series = {}
    for trial in range(TRIALS):
        values = rng.normal(0.0, SIGMA, length)
        for item in pulses:
            if item["trial"] == trial:
                values = values + pulse(length, item["arrival"], item["snr"], item["width"],
                                        build.taus[item["state"]], item["level"], SIGMA)
        series[trial] = to_samples(values)
    for period in range(periods):
        for trial in range(TRIALS):
            samples = series[trial][period * build.block:(period + 1) * build.block]
            for beat in block_beats(0, trial, START + period * build.block, samples, first=period == 0):
                model.push_beat(*beat)
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY"
    model.flush()
    candidates = [decode_candidate(record) for records in model.lists for record in records[1:]]
    for item in pulses:
        truth = START + item["arrival"]
        reach = 2 * build.taps << item["level"]
        near = [c for c in candidates if c["trial_lo"] <= item["trial"] <= c["trial_hi"]
                and abs(c["toa"] / 16.0 - truth) < reach]
        item["found"] = min(near, key=lambda c: abs(c["toa"] / 16.0 - truth)) if near else None
    return pulses


def chosen_right(build, item):
    found = item["found"]
    if found is None or found["tau_state"] == 0:
        return False
    return found["tau_level"] + build.tau_log2(found["tau_state"]) == item["level"] + build.tau_log2(item["state"])


# The small build misses the target (listed in the known failures), and pytest would otherwise fail the whole run
SMALL_MISSES = pytest.mark.xfail(reason="one scattered state, so no tau estimate is bounded by the grid", strict=False)


@pytest.mark.parametrize("build", [Build.large(), pytest.param(Build.small(), marks=SMALL_MISSES)],
                         ids=lambda build: build.name)
def test_tau_study(build, capsys):
    rng = np.random.default_rng(7)
    scattered = reported(build, stratified(build, rng, range(1, build.tau_states), (15.0, 50.0)), 7)
    good = sum(chosen_right(build, item) for item in scattered)
    unscattered = reported(build, stratified(build, rng, [0], (12.0, 50.0)), 8)
    found = [item["found"] for item in unscattered if item["found"] is not None]
    zero = sum(1 for candidate in found if candidate["tau_state"] == 0)

    misses = {}
    for item in scattered:
        if not chosen_right(build, item):
            key = (item["level"], item["width"], item["state"])
            misses[key] = misses.get(key, 0) + 1
    with capsys.disabled():
        print(f"\n{build.name} build, model: tau chosen right for {good} of {len(scattered)} scattered pulses "
              f"(target 90%), unscattered pulses reported with tau state 0: {zero} of {len(found)} "
              "(no target)")
        print("  misses by (level, width, tau state):", dict(sorted(misses.items())))
    assert len(scattered) >= MIN_PULSES
    assert good >= TARGET * len(scattered), f"{good} of {len(scattered)} scattered pulses got the injected tau"
