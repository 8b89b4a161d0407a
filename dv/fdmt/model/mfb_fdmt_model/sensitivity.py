"""Blocks of dispersed pulses on a flat baseline, and the sensitivity rule judged on a block's output samples."""

from dataclasses import dataclass

import numpy as np

from .paths import path_terms, trial_path
from .reference import float_dedisperse, pulse, snr, trial_snrs

# We compare expected S/N, as the model's own sensitivity check does: the spectra carry the pulses on a flat
# baseline with no noise, and both sides divide by the noise that SIGMA per sample would give their sums
BASELINE = 16
SIGMA = 4.0
PEAK = 200.0
RATIO_TARGET = 0.90
WIDTHS = (1.0, 2.0, 4.0)
# Pulses keep this many samples from either end of their block, so that every boxcar of the S/N measure fits
EDGE = 8


@dataclass
class PlacedPulse:
    block: int
    trial: int
    arrival: float  # band-top index
    width: float


@dataclass
class Verdict:
    pulse: PlacedPulse
    peak: int
    ratio: float

    @property
    def met(self):
        return abs(self.peak - self.pulse.trial) <= 1 and self.ratio >= RATIO_TARGET

    def describe(self, top):
        return (f"F {top}, block {self.pulse.block}, trial {self.pulse.trial}, width {self.pulse.width:g}, arrival "
                f"{self.pulse.arrival:.2f}: peak at trial {self.peak}, {self.ratio:.1%} of the float S/N")


def place_pulses(block, trials, blocks, per_block, rng):
    """per_block pulses in each of blocks blocks, spread evenly over the block's band-top times with a random
    jitter, at trials spread evenly over 0 .. trials - 1, and the widths in turn. Neighbours stay at least 0.7 of
    the spacing apart, and trial rises with arrival: a pulse of a later trial that sits a little earlier would run
    nearly parallel to its neighbour's path for hundreds of channels and lift the neighbour's S/N window."""
    placed = []
    spacing = (block - 2 * EDGE) / per_block
    for k in range(blocks):
        for i in range(per_block):
            arrival = k * block + EDGE + (i + float(rng.uniform(0.35, 0.65))) * spacing
            trial = min(int((i + float(rng.uniform(0.0, 1.0))) * trials / per_block), trials - 1)
            placed.append(PlacedPulse(k, trial, arrival, WIDTHS[len(placed) % len(WIDTHS)]))
    return placed


def pulse_spectra(top, channels, length, placed):
    """Channel values (channels x length) of the baseline with every pulse added, each scaled to PEAK."""
    signal = np.zeros((channels, length))
    for item in placed:
        shape = pulse(top, channels, item.trial, item.arrival, 1.0, length, item.width)
        signal += shape * (PEAK / shape.max())
    return np.clip(np.rint(BASELINE + signal), 0, 255).astype(np.int64)


def trial_terms(plan, active):
    """Samples that each trial sums, for the S/N of its output."""
    return np.array([path_terms(trial_path(plan, d)) for d in range(active)])


def unscaled(samples, offset, shift):
    """Sums from output samples scaled by OUT_OFFSET and OUT_SHIFT, each at the middle of the sums that round to it."""
    return np.asarray(samples, dtype=np.float64) * (1 << shift) + offset + ((1 << shift) - 1) / 2


def judge(plan, terms, sums, spectra, placed, block):
    """Verdicts of the pulses of one block, given the block's sums (trials x T) and the spectra from the block's
    first band-top index on."""
    verdicts = []
    floats = spectra.astype(np.float64)
    for item in placed:
        around = int(np.floor(item.arrival)) - item.block * block
        found = trial_snrs(sums, terms, BASELINE, SIGMA, around)
        peak = int(np.argmax(found))
        reference, reference_terms = float_dedisperse(floats, plan.top, item.trial)
        ideal = snr(reference, reference_terms, BASELINE, SIGMA, around)
        verdicts.append(Verdict(item, peak, float(found[peak] / ideal)))
    return verdicts


def summary(verdicts):
    ratios = np.array([verdict.ratio for verdict in verdicts])
    met = sum(verdict.met for verdict in verdicts)
    return (f"{met} of {len(verdicts)} pulses peak within one trial of the injected one with S/N at least "
            f"{RATIO_TARGET:.0%} of the float dedispersion's (ratio min {ratios.min():.1%}, median "
            f"{np.median(ratios):.1%})")
