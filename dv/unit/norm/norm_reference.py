"""Normalizer rules of the interface specification, written with NumPy for the unit tests"""

import math

import numpy as np

STRIDED = 32
MAD_SCALE = 1518
NORM_MAX = (1 << 15) - 1
NORM_MIN = -(1 << 15)


def slot_order(block, levels):
    order = []
    for j in range(block):
        order.append((0, j))
        level = 1
        while level < levels and (j + 1) % (1 << level) == 0:
            order.append((level, (j + 1) // (1 << level) - 1))
            level += 1
    return order


def level_samples(raw, levels):
    samples = [np.asarray(raw, dtype=np.int64)]
    for _ in range(1, levels):
        previous = samples[-1]
        samples.append(previous[0::2] + previous[1::2])
    return samples


def reciprocal(sigma):
    return (1 << 24) // sigma


def scale(x, baseline, recip):
    value = (((x << 4) - baseline) * recip) >> 16
    return max(NORM_MIN, min(NORM_MAX, value))


def statistics(x, baseline, sigma, seed, clip_k):
    """Median and sigma of the strided samples, after clipping"""
    strided = np.asarray(x[:: len(x) // STRIDED], dtype=np.int64) << 4
    values = strided.copy()
    if not seed and clip_k != 0:
        low = baseline - clip_k * sigma
        high = baseline + clip_k * sigma
        if np.count_nonzero(values > high) <= 16 and np.count_nonzero(values < low) <= 16:
            values = np.clip(values, low, high)
    median = math.floor(np.median(values))
    mad = math.floor(np.median(np.abs(values - median)))
    return median, (mad * MAD_SCALE) >> 10


def update(x, stats, seed, short, clip_k, shift, floor):
    """New (B, S, R) of a level"""
    floor = max(floor, 1)
    baseline, sigma, recip = stats
    if short:
        return (0, floor, reciprocal(floor)) if seed else stats
    median, estimate = statistics(x, baseline, sigma, seed, clip_k)
    if seed:
        new_baseline = median
        new_sigma = max(estimate, floor)
    else:
        new_baseline = baseline + ((median - baseline) >> shift)
        new_sigma = max(sigma + ((estimate - sigma) >> shift), floor)
    return new_baseline, new_sigma, reciprocal(new_sigma)
