"""The tau holder beside the ladder, the member fit and two fits that search the arrival, on test_tau_study's pulses."""

import os

import numpy as np
import pytest

from mfb_model import Build, make_templates

from tau_estimators import MemberEstimators, level_fit_choice, peak_fit_choice
from tau_float import FloatBank, band_name
from test_tau_study import BANDS, PHASES, SATURATION_EDGE, TARGET, injected_tau, reported, reported_tau, stratified

ESTIMATORS = ("holder", "ladder", "member fit", "level fit", "peak fit")
# The full study takes the pulses of test_tau_study in every band, CI one round at S/N 15 to 20 only
FULL = os.environ.get("MFB_TAU_STUDY", "") == "full"


def rounds_of(build, band):
    if not FULL:
        return 1
    return 3 if band[1] <= SATURATION_EDGE or not build.large_build else 1


def choices(build, estimators, bank, item):
    if item["found"] is None:
        return [None] * len(ESTIMATORS)
    return [reported_tau(build, item), estimators.ladder_choice(item["members"]),
            estimators.member_fit_choice(item["members"]), level_fit_choice(bank, item),
            peak_fit_choice(bank, item)]


@pytest.mark.parametrize("build", [Build.large(), Build.small()], ids=lambda build: build.name)
def test_tau_estimators(build, capsys):
    templates = make_templates(build)
    estimators = MemberEstimators(build, templates.shapes)
    bank = FloatBank(build, templates.shapes, templates.gd)
    rng = np.random.default_rng(7)
    bands = BANDS if FULL else BANDS[:1]
    rows = []
    for number, band in enumerate(bands):
        rounds = rounds_of(build, band)
        pulses = reported(build, stratified(build, rng, range(build.tau_states), band, rounds), 7 + number,
                          members=True)
        right = np.array([[choice == injected_tau(build, item) for choice in choices(build, estimators, bank, item)]
                          for item in pulses])
        scattered = np.array([bool(item["state"]) for item in pulses])
        rows.append((band, rounds, scattered.sum(), right[scattered].sum(axis=0), (~scattered).sum(),
                     right[~scattered].sum(axis=0)))

    with capsys.disabled():
        print(f"\n{build.name} build, tau estimators on the model's cluster members: share of scattered pulses with "
              "the injected raw tau, and of unscattered pulses called unscattered (target 90% of scattered pulses "
              f"below S/N {SATURATION_EDGE:g})")
        print(f"  {'S/N':>8} {'scattered':>9}" + "".join(f" {name:>10}" for name in ESTIMATORS)
              + f" {'unscattered':>11}" + "".join(f" {name:>10}" for name in ESTIMATORS))
        for band, _, count, good, plain, plain_good in rows:
            print(f"  {band_name(band):>8} {count:9d}" + "".join(f" {value / count:10.1%}" for value in good)
                  + f" {plain:11d}" + "".join(f" {value / plain:10.1%}" for value in plain_good))

    # Every level, width and phase once per round and scattered state, and once per round unscattered
    combos = build.levels * 2 * len(PHASES)
    for band, rounds, count, good, plain, _ in rows:
        assert count == combos * (build.tau_states - 1) * rounds, band
        assert plain == combos * rounds, band
    _, _, count, good, _, _ = rows[0]
    for name, value in zip(ESTIMATORS[1:3], good[1:3]):
        assert value < TARGET * count, f"the {name} meets the target at S/N 15 to 20 ({value} of {count})"
