"""Integer FDMT of one beam's spectra with a loaded plan: stage-1 rows, then the stage-2 sums of a block."""

import numpy as np

ROW_MASK = 0xFFFF
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1


def shifted(row, shift):
    """row(t - shift), zero before the first spectrum."""
    if shift == 0:
        return row
    out = np.zeros_like(row)
    if shift < row.shape[0]:
        out[shift:] = row[:row.shape[0] - shift]
    return out


def init_rows(plan, spectra, capacity=None):
    """Level-0 rows of every channel: row j at t sums the channel's values t - j .. t. A row whose running number
    is at or above the level's capacity is not kept and reads as zero."""
    length = spectra.shape[1]
    padded = np.concatenate([np.zeros((spectra.shape[0], 1), dtype=np.int64), spectra.astype(np.int64)], axis=1)
    running = np.cumsum(padded, axis=1)
    rows = []
    number = 0
    for c, count in enumerate(plan.rows[0]):
        block = np.zeros((count, length), dtype=np.int64)
        for j in range(count):
            if capacity is None or number + j < capacity:
                # sum over t - j .. t is running[t + 1] - running[t - j], with zero before the start
                start = np.arange(length) - j
                block[j] = running[c, 1:] - running[c, np.maximum(start, 0)]
        number += count
        rows.append(block & ROW_MASK)
    return rows


def merge(plan, m, below, kept_below, capacity=None):
    """Level-m rows from level m-1. kept_below[s] is the number of leading rows of sub-band s kept at level m-1.
    Returns the rows, the rows kept, and the rows computed with an operand that read as zero."""
    errors = 0
    rows = []
    kept = []
    number = 0
    length = below[0].shape[1]
    for s, count in enumerate(plan.rows[m]):
        lower = below[2 * s + 1]
        upper = below[2 * s]
        block = np.zeros((count, length), dtype=np.int64)
        for j in range(count):
            row_lower, row_upper = plan.split(m, s, j)
            value = np.zeros(length, dtype=np.int64)
            zero = False
            if row_lower < min(lower.shape[0], kept_below[2 * s + 1]):
                value += lower[row_lower]
            else:
                zero = True
            if row_upper < min(upper.shape[0], kept_below[2 * s]):
                value += shifted(upper[row_upper], row_lower)
            else:
                zero = True
            errors += zero
            if capacity is None or number + j < capacity:
                block[j] = value & ROW_MASK
        kept.append(count if capacity is None else max(0, min(count, capacity - number)))
        number += count
        rows.append(block)
    return rows, kept, errors


def kept_rows(counts, capacity):
    kept = []
    number = 0
    for count in counts:
        kept.append(count if capacity is None else max(0, min(count, capacity - number)))
        number += count
    return kept


def stage1(plan, spectra, capacities=None):
    """Level-K rows of every sub-band over the spectra given (channels x time, after mask and fill), taking the
    spectra before the first as zero. capacities gives the row capacity of every level. Returns the rows, the
    number of rows kept in every level-K sub-band, and the plan errors of one spectrum."""
    capacity = (lambda m: None) if capacities is None else (lambda m: capacities[m])
    rows = init_rows(plan, spectra, capacity(0))
    kept = kept_rows(plan.rows[0], capacity(0))
    errors = 0
    for m in range(1, plan.levels + 1):
        rows, kept, level_errors = merge(plan, m, rows, kept, capacity(m))
        errors += level_errors
    return rows, kept, errors


def stage2(plan, rows, active, cache_beats, offset=0, shift=0, kept=None):
    """Output samples of trials 0..active-1 for one block whose first band-top sample is column 0 of rows.
    Returns (samples [active x T], raw sums, saturations, output samples with a term read as zero). The last
    two are arrays with one count per trial."""
    block = plan.block
    sums = np.zeros((active, block), dtype=np.int64)
    zeroed = np.zeros((active, block), dtype=bool)
    for s in range(plan.subbands):
        limit = ((block - 1 + plan.trial_offset(s, active - 1)) >> 3) + 1
        starts = {}
        for d in range(active):
            starts.setdefault(plan.trial_row(s, d), plan.trial_offset(s, d) >> 3)
        usable = len(rows[s]) if kept is None else min(len(rows[s]), kept[s])
        for d in range(active):
            j = plan.trial_row(s, d)
            if j >= usable:
                zeroed[d] = True
                continue
            low = 8 * starts[j]
            high = 8 * min(starts[j] + cache_beats, limit)
            positions = plan.trial_offset(s, d) + np.arange(block)
            inside = (positions >= low) & (positions < high) & (positions < rows[s].shape[1])
            zeroed[d] |= ~inside
            sums[d, inside] += rows[s][j][positions[inside]]
    scaled = (sums - offset) >> shift
    saturations = np.count_nonzero((scaled < SAMPLE_MIN) | (scaled > SAMPLE_MAX), axis=1)
    samples = np.clip(scaled, SAMPLE_MIN, SAMPLE_MAX)
    return samples, sums, saturations, np.count_nonzero(zeroed, axis=1)


def block_span(plan, active):
    """Spectra a block depends on, counted from its first band-top index: T + A - 1."""
    return plan.block + active - 1


def dedisperse_block(plan, spectra, active, cache_beats, offset=0, shift=0):
    """One block from spectra kT .. kT + T + A - 2 of one beam (channels x (T + A - 1))."""
    rows, _, _ = stage1(plan, spectra)
    return stage2(plan, rows, active, cache_beats, offset, shift)
