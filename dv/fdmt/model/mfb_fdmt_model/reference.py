"""Float dedispersion with exact f^-2 delays, dispersed pulses, and the S/N measure shared by both sides."""

import numpy as np

WIDTHS = (1, 2, 4)


def edge_delay(top, channels, edges):
    """Delay of edge e from the band top as a fraction of the delay across the band (float, exact f^-2)."""
    freq = top - np.asarray(edges, dtype=np.float64)
    bottom = float(top - channels)
    return (1.0 / (freq * freq) - 1.0 / (top * top)) / (1.0 / (bottom * bottom) - 1.0 / (top * top))


def pulse(top, channels, trial, arrival, fluence, length, width=1.0, oversample=64):
    """Signal of a pulse of the given width (samples) reaching the band top at arrival and sweeping trial samples
    across the band, as channels x length floats. Each channel receives fluence in all."""
    signal = np.zeros((channels, length))
    offsets = (np.arange(oversample) + 0.5) / oversample
    for c in range(channels):
        starts = arrival + trial * edge_delay(top, channels, c + offsets)

        # overlap of [start, start + width) with every sample [t, t + 1) that the pulse reaches
        first = max(int(np.floor(starts.min())), 0)
        last = min(int(np.ceil(starts.max() + width)), length)
        if last <= first:
            continue
        samples = np.arange(first, last)
        low = np.maximum(starts[:, None], samples[None, :])
        high = np.minimum(starts[:, None] + width, samples[None, :] + 1)
        signal[c, first:last] = np.clip(high - low, 0.0, None).sum(axis=0) * fluence / (width * oversample)
    return signal


def float_path(top, channels, trial):
    """Samples after the band-top time that channel c covers along the exact curve, (first, last) per channel. A
    pulse one sample wide that reaches the channel's bottom edge at a whole sample also fills that sample."""
    delays = trial * edge_delay(top, channels, np.arange(channels + 1))
    return np.floor(delays[:-1]).astype(np.int64), np.floor(delays[1:]).astype(np.int64)


def float_dedisperse(spectra, top, trial):
    """Sum along the exact f^-2 curve of a (float) trial for every band-top time whose path fits in the spectra.
    Returns the series and the number of samples in each sum."""
    channels, length = spectra.shape
    first, last = float_path(top, channels, trial)
    span = int(last.max()) + 1
    series = np.zeros(length - span + 1)
    for c in range(channels):
        for q in range(first[c], last[c] + 1):
            series += spectra[c, q:q + length - span + 1]
    return series, int((last - first + 1).sum())


def snr(series, terms, mean, sigma, around, reach=3):
    """Peak S/N near sample around over boxcars of WIDTHS, for a sum of terms samples of the given mean and sigma."""
    best = -np.inf
    excess = np.asarray(series, dtype=np.float64) - terms * mean
    low = max(around - reach, 0)
    for width in WIDTHS:
        high = min(around + reach + 1, len(excess) - width + 1)
        if high <= low:
            continue
        boxes = np.array([excess[t:t + width].sum() for t in range(low, high)])
        best = max(best, boxes.max() / (sigma * np.sqrt(terms * width)))
    return best


def trial_snrs(samples, terms, mean, sigma, around, reach=3):
    """snr() of every row of samples (trials x time) at once, terms holding each trial's number of summed samples."""
    samples = np.asarray(samples, dtype=np.float64)
    terms = np.asarray(terms, dtype=np.float64)
    best = np.full(samples.shape[0], -np.inf)
    low = max(around - reach, 0)
    for width in WIDTHS:
        high = min(around + reach + 1, samples.shape[1] - width + 1)
        if high <= low:
            continue
        excess = samples[:, low:high + width - 1] - terms[:, None] * mean
        boxes = sum(excess[:, shift:shift + high - low] for shift in range(width))
        best = np.maximum(best, boxes.max(axis=1) / (sigma * np.sqrt(terms * width)))
    return best
