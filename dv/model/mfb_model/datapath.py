"""Decimation, normalizer, filter bank and peak detector of one series-block."""

from dataclasses import dataclass

import numpy as np

NORM_MIN = -(1 << 15)
NORM_MAX = (1 << 15) - 1
SNR_MIN = -(1 << 19)
SNR_MAX = (1 << 19) - 1
STRIDED = 32
MAD_SCALE = 1518
MAD_SCALE_SHIFT = 10
RECIP_SHIFT = 24


def slot_order(build):
    """Post-order list of (level, position) for one series-block."""
    order = []
    for sample in range(build.block):
        order.append((0, sample))
        level = 1
        while level < build.levels and (sample + 1) % (1 << level) == 0:
            order.append((level, ((sample + 1) >> level) - 1))
            level += 1
    return order


def slot_index(build):
    """Slot number of every (level, position)."""
    return {key: number for number, key in enumerate(slot_order(build))}


def decimate(raw, pad, levels):
    values = [np.asarray(raw, dtype=np.int64)]
    padding = [np.asarray(pad, dtype=bool)]
    for _ in range(1, levels):
        values.append(values[-1][0::2] + values[-1][1::2])
        padding.append(padding[-1][0::2] | padding[-1][1::2])
    return values, padding


# Normalizer

@dataclass
class Stats:
    baseline: int = 0
    sigma: int = 1
    recip: int = 1 << RECIP_SHIFT


def reciprocal(sigma):
    return (1 << RECIP_SHIFT) // sigma


def scale_level(samples, padding, stats, seed):
    if seed:
        return np.zeros(len(samples), dtype=np.int64)
    scaled = (((samples << 4) - stats.baseline) * stats.recip) >> 16
    scaled = np.clip(scaled, NORM_MIN, NORM_MAX)
    scaled[padding] = 0
    return scaled


def strided_positions(length):
    return [index * length // STRIDED for index in range(STRIDED)]


def median_of_32(values):
    ordered = sorted(values)
    return (ordered[15] + ordered[16]) >> 1


def level_statistics(samples, stats, seed, clip_k):
    """Median and sigma of the strided samples, in Q4, after clipping."""
    strided = [int(samples[position]) << 4 for position in strided_positions(len(samples))]
    inputs = strided
    if not seed and clip_k != 0:
        low = stats.baseline - clip_k * stats.sigma
        high = stats.baseline + clip_k * stats.sigma
        above = sum(1 for value in strided if value > high)
        below = sum(1 for value in strided if value < low)
        if above <= 16 and below <= 16:
            inputs = [min(max(value, low), high) for value in strided]
    median = median_of_32(inputs)
    deviations = sorted(abs(value - median) for value in inputs)
    mad = (deviations[15] + deviations[16]) >> 1
    sigma = (mad * MAD_SCALE) >> MAD_SCALE_SHIFT
    return median, sigma


def update_stats(samples, stats, seed, short, clip_k, shift, floor):
    floor = max(floor, 1)
    if short:
        if seed:
            return Stats(0, floor, reciprocal(floor))
        return Stats(stats.baseline, stats.sigma, stats.recip)
    median, sigma = level_statistics(samples, stats, seed, clip_k)
    if seed:
        baseline = median
        new_sigma = max(sigma, floor)
    else:
        baseline = stats.baseline + ((median - stats.baseline) >> shift)
        new_sigma = max(stats.sigma + ((sigma - stats.sigma) >> shift), floor)
    return Stats(baseline, new_sigma, reciprocal(new_sigma))


# Filter bank

def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def effective_coefficients(raw, build):
    """Taps the filter applies, with the unscattered templates folded."""
    coefficients = np.array([[to_signed(int(value), 12) for value in row] for row in raw], dtype=np.int64)
    taps = build.taps
    for template in range(min(2, build.templates)):
        row = coefficients[template].copy()
        for tap in range(taps // 2, taps - 1):
            row[tap] = coefficients[template][taps - 2 - tap]
        row[taps - 1] = 0
        coefficients[template] = row
    return coefficients


def filter_level(normalized, history, coefficients):
    """Template outputs [templates, n] and the new history (oldest first)."""
    extended = np.concatenate([history, normalized]).astype(np.int64)
    outputs = np.empty((coefficients.shape[0], len(normalized)), dtype=np.int64)
    for template, row in enumerate(coefficients):
        outputs[template] = np.convolve(extended, row, mode="valid")
    outputs = np.clip(outputs >> 11, SNR_MIN, SNR_MAX)
    return outputs, extended[len(extended) - len(history):].copy()


def saturated_windows(normalized, history):
    """Per output sample, whether any normalized sample in its filter window sits at a rail of the clamp."""
    extended = np.concatenate([history, normalized]).astype(np.int64)
    rails = np.concatenate([[0], np.cumsum((extended == NORM_MIN) | (extended == NORM_MAX))])
    taps = len(history) + 1
    return (rails[taps:] - rails[:len(normalized)]) > 0


# Peak detector

SHADOW_NONE = 31


@dataclass
class LevelLookback:
    tail: object = None        # outputs [templates, 2] of the previous block's last two samples
    pending_above: bool = False
    pending_gd: int = 0
    shadow_snr: int = 0        # S/N of the level's last unscattered peak
    shadow_age: int = SHADOW_NONE   # level samples from that peak to the block's last sample
    tail_saturated: object = None   # saturated windows of the previous block's last two samples


@dataclass
class Peak:
    level: int
    offset: int
    frac: int
    template: int
    snr: int
    gd: int
    tau_state: int
    tau8: int
    slot: int
    saturated: bool = False


def rounded_ratio(numerator, denominator, scale):
    """sign(num) * ((floor(scale |num| / den) + 1) >> 1), or 0 when den is 0."""
    if denominator == 0:
        return 0
    quotient = (scale * abs(numerator)) // denominator
    value = (quotient + 1) >> 1
    return -value if numerator < 0 else value


def time_fraction(before, peak, after):
    return rounded_ratio(after - before, 2 * (2 * peak - before - after), 32)


def tau_refinement(narrower, peak, wider):
    return rounded_ratio(wider - narrower, 2 * (2 * peak - narrower - wider), 16)


VERTEX_LIMIT = 16


def vertex_value(before, peak, after):
    """Parabola through three outputs at its vertex offset rounded to sixteenths, times 512."""
    denominator = 2 * (2 * peak - before - after)
    offset = 0
    if denominator > 0:
        offset = rounded_ratio(after - before, denominator, 32)
        offset = max(-VERTEX_LIMIT, min(VERTEX_LIMIT, offset))
    return 512 * peak + 16 * offset * (after - before) + offset * offset * (before + after - 2 * peak)


def tau_choice(build, level, window):
    """(tau state, tau8) of a peak from every template's outputs [templates, 3] at n - 1, n and n + 1."""
    values = [vertex_value(int(row[0]), int(row[1]), int(row[2])) for row in window]
    template = values.index(max(values))
    state = template >> 1
    if state == 0:
        return 0, 0
    refine = 0
    if state == build.interior_state:
        refine = tau_refinement(values[template - 2], values[template], values[template + 2])
    return state, 8 * (level + build.tau_log2(state)) + refine


def tau_class(build, level, state):
    """2 when the tau state is bounded by the grid on both sides, 1 at an open edge, 0 when unscattered."""
    if state == 0:
        return 0
    bounded_below = state > 1 or level == 0
    bounded_above = state < build.tau_states - 1 or level == build.levels - 1
    return 2 if bounded_below and bounded_above else 1


def find_peaks(build, level, outputs, lookback, continues, seed, threshold, gd, slots, saturated=None):
    """Peaks confirmed in this block at one level, and the look-back left for the next block.

    outputs is [templates, n] for the block. continues is true when the previous block's samples
    belong to the same run. gd is the block's group delay per template. saturated marks the
    samples whose filter window holds a normalized sample at a rail (none when not given).
    """
    length = outputs.shape[1]
    if saturated is None:
        saturated = np.zeros(length, dtype=bool)
    peaks = []
    window = build.taps // 2

    # The last unscattered peak, as a sample number of this block
    shadow_snr, shadow_at = 0, None
    if not seed and continues and lookback.tail is not None and lookback.shadow_age < SHADOW_NONE:
        shadow_snr, shadow_at = lookback.shadow_snr, -1 - lookback.shadow_age

    if not seed:
        if continues and lookback.tail is not None:
            sequence = np.concatenate([lookback.tail, outputs], axis=1)
            tail_saturated = lookback.tail_saturated
            if tail_saturated is None:
                tail_saturated = np.zeros(2, dtype=bool)
            rails = np.concatenate([tail_saturated, saturated])
        else:
            sequence = outputs
            rails = saturated
        lead = sequence.shape[1] - length
        selected = sequence.max(axis=0)
        winner = sequence.argmax(axis=0)
        rising = selected[:-2] < selected[1:-1]
        falling = selected[1:-1] >= selected[2:]

        for position in np.flatnonzero(rising & falling) + 1:
            value = selected[position]
            sample = int(position - lead)
            if sample < 0:
                above = lookback.pending_above
                delay = lookback.pending_gd
            else:
                above = value > threshold
                delay = None
            if not above:
                continue
            template = int(winner[position])
            if delay is None:
                delay = gd[template]
            frac = time_fraction(int(sequence[template, position - 1]), int(value),
                                 int(sequence[template, position + 1]))
            state, tau8 = tau_choice(build, level, sequence[:, position - 1:position + 2])
            if state == 0:
                shadow_snr, shadow_at = int(value), sample
            elif shadow_at is not None and sample - shadow_at <= window and shadow_snr >= value:
                # The scattered templates' second maximum after a brighter unscattered peak
                state, tau8 = 0, 0
            peaks.append(Peak(level=level, offset=sample, frac=frac, template=template, snr=int(value),
                              gd=int(delay), tau_state=state, tau8=tau8, slot=slots[(level, sample + 1)],
                              saturated=bool(rails[position - 1:position + 2].any())))

    last = outputs[:, length - 1]
    best = int(last.max())
    age = SHADOW_NONE if shadow_at is None else min(SHADOW_NONE, length - 1 - shadow_at)
    after = LevelLookback(tail=outputs[:, length - 2:].copy(),
                          pending_above=(not seed) and best > threshold,
                          pending_gd=int(gd[int(last.argmax())]),
                          shadow_snr=shadow_snr if age < SHADOW_NONE else 0, shadow_age=age,
                          tail_saturated=np.asarray(saturated[length - 2:], dtype=bool).copy())
    return peaks, after


def toa_of(index, level, offset, frac, gd):
    group = (gd << level) - 8 * ((1 << level) - 1)
    return ((index << 4) + (((16 * offset) + frac) << level) - group) & ((1 << 68) - 1)
