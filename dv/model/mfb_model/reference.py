"""Float reference for the S/N, time and tau targets."""

import numpy as np

from .templates import level_sums, parabola_vertex


def normalize(raw, level, baseline, sigma):
    """Level samples of raw input, scaled to zero mean and unit noise.

    baseline and sigma are per raw sample (the injected noise), so a level's sigma is sigma * sqrt(2^level).
    """
    values = level_sums(raw, level)
    scale = float(1 << level)
    return (values - baseline * scale) / (sigma * np.sqrt(scale))


def outputs(normalized, shapes):
    """Float filter outputs [templates, n], causal, with zero history."""
    length = len(normalized)
    return np.array([np.convolve(normalized, shape)[:length] for shape in shapes])


def peak(responses, first=0, last=None):
    """Best (snr, position, template) in [first, last), the position refined by a parabola."""
    window = responses[:, first:last]
    best = window.max(axis=0)
    position = int(np.argmax(best)) + first
    template = int(np.argmax(responses[:, position]))
    row = responses[template]
    fraction = 0.0
    if 0 < position < responses.shape[1] - 1:
        fraction = parabola_vertex(row[position - 1], row[position], row[position + 1])
    return float(responses[template, position]), position + fraction, template


def arrival(block_index, level, position, gd):
    """Raw sample time of a float peak at a level position, by the time-of-arrival identity."""
    scale = float(1 << level)
    return block_index + (position - gd / 16.0) * scale + (scale - 1.0) / 2.0


def toa_error_level_samples(toa_sixteenths, true_arrival, level):
    return abs(toa_sixteenths / 16.0 - true_arrival) / float(1 << level)


def normalize_with_stats(level_values, baseline, sigma):
    """Float normalization of level samples by the block's own statistics (Q4 baseline and sigma)."""
    return (np.asarray(level_values, dtype=float) - baseline / 16.0) / (sigma / 16.0)
