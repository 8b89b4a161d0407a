"""Spectra for the front end's tests: noise, dispersed pulses and their expected peaks."""

import numpy as np

from mfb_fdmt_model import path_terms, trial_path
from mfb_fdmt_model.reference import pulse, snr

NOISE_MEAN = 24
NOISE_SPREAD = 8


class Spectra:
    """Channel values of every beam and index: uniform noise, with pulses added where placed."""

    def __init__(self, build, seed, length):
        rng = np.random.default_rng(seed)
        self.build = build
        self.length = length
        self.values = rng.integers(NOISE_MEAN - NOISE_SPREAD, NOISE_MEAN + NOISE_SPREAD + 1,
                                   (build.beams, build.channels, length)).astype(np.int64)
        self.pulses = []

    def add_pulse(self, beam, top, trial, arrival, height=120.0, width=1.0):
        """A pulse reaching the band top at arrival (index) and sweeping trial samples across the band."""
        span = int(arrival) + trial + int(width) + 2
        shape = pulse(top, self.build.channels, trial, arrival, 1.0, span, width)
        self.values[beam, :, :span] += np.rint(shape * height / shape.max()).astype(np.int64)
        np.clip(self.values, 0, 255, out=self.values)
        self.pulses.append((beam, trial, arrival))

    def __call__(self, beam, index):
        return self.values[beam, :, index % self.length]


def peak_trial(sets, plan, beam, arrival, trials):
    """Trial of the highest S/N near a pulse's arrival in the model's block sets, measured as the model's
    sensitivity check measures it: boxcars over the trial's sum against the noise of its path."""
    block = plan.block
    k = int(arrival) // block
    sigma = np.sqrt(((2 * NOISE_SPREAD + 1) ** 2 - 1) / 12)
    for item in sets:
        if item.beam == beam and item.block == k:
            around = int(arrival) - k * block
            scores = [snr(item.samples[d], path_terms(trial_path(plan, d)), NOISE_MEAN, sigma, around)
                      for d in range(trials)]
            return int(np.argmax(scores))
    return None
