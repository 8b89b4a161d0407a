"""How far any tau estimator on this bank can go: the ideal filter and a fit to the bank's outputs, per S/N band."""

import os

import numpy as np
import pytest

from mfb_model import Build, make_templates

from tau_float import BANDS, PHASES, FloatBank, band_name, ideal_study, model_fit, stratified
from test_tau_study import reported

TARGET = 0.90
# Every level, width, tau state and phase once per round and band in CI, more rounds behind the variable
ROUNDS = int(os.environ.get("MFB_TAU_ROUNDS", "1"))
# Rounds of the bank fit at S/N 15 to 20, one in CI
FIT_ROUNDS = {"large": 30, "small": 120} if os.environ.get("MFB_TAU_STUDY", "") == "full" else None


@pytest.mark.parametrize("build", [Build.large(), Build.small()], ids=lambda build: build.name)
def test_tau_bounds(build, capsys):
    templates = make_templates(build)
    bank = FloatBank(build, templates.shapes, templates.gd)
    rng = np.random.default_rng(17)
    rounds = ROUNDS * (1 if build.large_build else 3)
    rows = []
    for band in BANDS:
        pulses = stratified(build, rng, band, rounds)
        ideal = ideal_study(build, bank, pulses, rng)
        fit = model_fit(build, bank, reported(build, pulses, 31 + len(rows), trace=True))
        results = list(zip(ideal, fit))
        scattered = [result for result, item in zip(results, pulses) if item["state"]]
        unscattered = [result for result, item in zip(results, pulses) if not item["state"]]
        rows.append((band, len(scattered), np.sum(scattered, axis=0), len(unscattered), np.sum(unscattered, axis=0)))

    with capsys.disabled():
        print(f"\n{build.name} build, tau choice of the ideal float filter and of a float fit to the model's filter "
              "outputs, both searching the arrival (target 90% of scattered pulses)")
        print(f"  {'S/N':>8} {'scattered':>9} {'ideal':>15} {'bank fit':>15} {'unscattered':>11} {'ideal':>15} "
              f"{'bank fit':>15}")
        for band, count, (ideal, fit), plain, (plain_ideal, plain_fit) in rows:
            print(f"  {band_name(band):>8} {count:9d} {ideal:5d} ({ideal / count:6.1%}) {fit:5d} ({fit / count:6.1%}) "
                  f"{plain:11d} {plain_ideal:5d} ({plain_ideal / plain:6.1%}) {plain_fit:5d} "
                  f"({plain_fit / plain:6.1%})")

    for band, count, (ideal, fit), _, _ in rows:
        assert count >= 64 * ROUNDS, band
        assert ideal >= TARGET * count, f"the ideal filter chooses the injected tau for {ideal} of {count} at {band}"


@pytest.mark.parametrize("build", [Build.large(), Build.small()], ids=lambda build: build.name)
def test_fit_bound(build, capsys):
    templates = make_templates(build)
    bank = FloatBank(build, templates.shapes, templates.gd)
    rng = np.random.default_rng(23)
    rounds = FIT_ROUNDS[build.name] if FIT_ROUNDS else 1
    band = BANDS[0]
    good = count = 0
    for number in range(rounds):
        pulses = stratified(build, rng, band, 1)
        fit = model_fit(build, bank, reported(build, pulses, 101 + number, trace=True))
        scattered = [right for right, item in zip(fit, pulses) if item["state"]]
        good += sum(scattered)
        count += len(scattered)
    share = good / count
    error = np.sqrt(share * (1.0 - share) / count)

    with capsys.disabled():
        print(f"\n{build.name} build, bank fit at S/N {band_name(band)}: {good} of {count} scattered pulses "
              f"({share:.1%}, standard error {error:.2%}), {(share - TARGET) / error:+.1f} standard errors from the "
              f"{TARGET:.0%} line")

    assert count == rounds * build.levels * 2 * (build.tau_states - 1) * len(PHASES)
