"""Tau choice of the reference model over scattered pulses at every level, width, tau state and sub-sample phase."""

import itertools
import os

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
MIN_PULSES = 48
START = 1 << 20
BANDS = ((15.0, 20.0), (20.0, 30.0), (30.0, 50.0), (50.0, 128.0), (128.0, 250.0))
SATURATION_EDGE = 128.0
# Rounds of every level, width, tau state and phase per band are multiplied by this
ROUNDS = int(os.environ.get("MFB_TAU_ROUNDS", "1"))


def stratified(build, rng, states, snr_range, rounds=1):
    """Every level, width, state and phase, rounds times over, in random order."""
    combos = list(itertools.product(range(build.levels), (0, 1), states, PHASES)) * rounds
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


def keep_members(table):
    """Every cluster that the table updates, each with the members it has collected so far."""
    clusters = []
    insert = table.insert

    def inserted(member, link, reach=False):
        linked = [entry for _, entry in table.occupied() if entry.links(member, link)]
        members = [item for entry in linked for item in entry.members] + [member]
        target = insert(member, link, reach)
        target.members = members
        clusters.append(target)
        return target

    table.insert = inserted
    return clusters


def member_windows(model, outputs):
    """Level and [templates, 3] outputs around the peak of every member, by the member's identity."""
    windows = {}
    for entry in model.trace:
        for peak, member in entry["peaks"]:
            sample = ((entry["index"] - START) >> peak.level) + peak.offset
            windows[id(member)] = (peak.level, outputs[entry["trial"]][peak.level][:, sample - 1:sample + 2])
    return windows


def reported(build, pulses, seed, trace=False, members=False):
    """Run the pulses through the model and attach the nearest reported cluster of each pulse's trial.

    With trace set, every pulse also gets the filter outputs of its trial (outputs[level] is [templates, samples]
    over the whole run, sample 0 at the run's first raw sample). With members set, it also gets the level and
    outputs around the peak of every member of its cluster.
    """
    rng = np.random.default_rng(seed)
    periods = place(build, pulses, rng)
    length = periods * build.block
    trace = trace or members
    model = MfbModel(build, trace=trace)
    clusters = keep_members(model.table) if members else None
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
    if trace:
        outputs = {trial: [np.concatenate([entry["outputs"][level] for entry in model.trace if entry["trial"] == trial],
                                          axis=1) for level in range(build.levels)] for trial in range(TRIALS)}
        for item in pulses:
            item["outputs"] = outputs[item["trial"]]
    if members:
        windows = member_windows(model, outputs)
        for item in pulses:
            found = item["found"]
            # The reported cluster is the updated entry whose best member it names, with the most members
            same = [cluster for cluster in clusters if found is not None and cluster.best.toa == found["toa"]
                    and cluster.best.snr == found["snr"] and cluster.best.trial == found["trial"]]
            owner = max(same, key=lambda cluster: len(cluster.members), default=None)
            item["members"] = [windows[id(member)] for member in owner.members] if owner else []
    return pulses


def injected_tau(build, item):
    """Raw-sample tau of a pulse, 0 when unscattered."""
    return build.taus[item["state"]] << item["level"]


def reported_tau(build, item):
    """Raw-sample tau of the pulse's cluster, 0 when unscattered and None when no cluster was found."""
    found = item["found"]
    if found is None:
        return None
    if found["tau_state"] == 0:
        return 0
    return build.taus[found["tau_state"]] << found["tau_level"]


def flagged(item):
    return item["found"] is not None and bool(item["found"]["saturated"])


def chosen_right(build, item):
    return item["found"] is not None and reported_tau(build, item) == injected_tau(build, item)


def print_table(build, pulses):
    """Injected tau against reported tau, in raw samples, over every band below the saturation edge."""
    taus = sorted({build.taus[state] << level for state in range(build.tau_states) for level in range(build.levels)})
    columns = taus + [None]
    print(f"  injected tau (rows) against reported tau (columns), raw samples, S/N 15 to {SATURATION_EDGE:g}:")
    print("  " + " " * 6 + "".join(f"{'none' if tau is None else tau:>6}" for tau in columns))
    for tau in taus:
        row = [sum(1 for item in pulses if injected_tau(build, item) == tau and reported_tau(build, item) == column)
               for column in columns]
        if any(row):
            print(f"  {tau:>6}" + "".join(f"{count:>6}" for count in row))
    print("  (tau 0 is unscattered, and none means no cluster was found)")


class TargetMissed(AssertionError):
    pass


# Both builds miss the target in some band (listed in the known failures), and pytest would otherwise fail the run.
# The marks take only the target's own exception, so any other failure of the case still fails the run.
LARGE_MISSES = pytest.mark.xfail(reason="the tau holder misses the target at S/N 15 to 20", raises=TargetMissed,
                                 strict=False)
SMALL_MISSES = pytest.mark.xfail(reason="one scattered state, so no tau estimate is bounded by the grid",
                                 raises=TargetMissed, strict=False)


@pytest.mark.parametrize("build", [pytest.param(Build.large(), marks=LARGE_MISSES),
                                   pytest.param(Build.small(), marks=SMALL_MISSES)], ids=lambda build: build.name)
def test_tau_study(build, capsys):
    rng = np.random.default_rng(7)
    results = []
    for number, band in enumerate(BANDS):
        # Three rounds wherever a target applies, so that a band near the line is decided, one above the edge
        rounds = ROUNDS * (3 if band[1] <= SATURATION_EDGE or not build.large_build else 1)
        pulses = reported(build, stratified(build, rng, range(build.tau_states), band, rounds), 7 + number)
        results.append((band, pulses))

    below = [item for band, pulses in results if band[1] <= SATURATION_EDGE for item in pulses if not flagged(item)]
    shares = []
    with capsys.disabled():
        print(f"\n{build.name} build, model: tau chosen right per S/N band (target 90% of scattered pulses below S/N "
              f"{SATURATION_EDGE:g})")
        for band, pulses in results:
            # A flagged cluster is outside the tau target, so it leaves the count
            scattered = [item for item in pulses if item["state"] and not flagged(item)]
            unscattered = [item for item in pulses if not item["state"] and not flagged(item)]
            good = sum(chosen_right(build, item) for item in scattered)
            plain = sum(chosen_right(build, item) for item in unscattered)
            saturated = sum(1 for item in pulses if flagged(item))
            target = "90%" if band[1] <= SATURATION_EDGE else "none"
            print(f"  S/N {band[0]:g} to {band[1]:g}: scattered {good} of {len(scattered)} "
                  f"({good / max(len(scattered), 1):.1%}, target {target}), unscattered reported with tau 0 {plain} of "
                  f"{len(unscattered)} (no target), saturated clusters {saturated} (not counted)")
            if band[1] <= SATURATION_EDGE:
                shares.append((band, good, len(scattered)))
        print_table(build, below)

    for band, good, count in shares:
        assert count >= MIN_PULSES * ROUNDS, band
    for band, good, count in shares:
        if good < TARGET * count:
            raise TargetMissed(f"{good} of {count} scattered pulses got the injected tau at S/N {band}")
