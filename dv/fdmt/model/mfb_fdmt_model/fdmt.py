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


def init_rows(plan, spectra):
    """Level-0 rows of every channel: row j at t sums the channel's values t - j .. t."""
    length = spectra.shape[1]
    padded = np.concatenate([np.zeros((spectra.shape[0], 1), dtype=np.int64), spectra.astype(np.int64)], axis=1)
    running = np.cumsum(padded, axis=1)
    rows = []
    for c, count in enumerate(plan.rows[0]):
        block = np.zeros((count, length), dtype=np.int64)
        for j in range(count):
            # sum over t - j .. t is running[t + 1] - running[t - j], with zero before the start
            start = np.arange(length) - j
            block[j] = running[c, 1:] - running[c, np.maximum(start, 0)]
        rows.append(block & ROW_MASK)
    return rows


def merge(plan, m, below):
    """Level-m rows from level m-1. Returns the rows and the operand reads outside a row count."""
    errors = 0
    rows = []
    length = below[0].shape[1]
    for s, count in enumerate(plan.rows[m]):
        lower = below[2 * s + 1]
        upper = below[2 * s]
        block = np.zeros((count, length), dtype=np.int64)
        for j in range(count):
            row_lower, row_upper = plan.split(m, s, j)
            value = np.zeros(length, dtype=np.int64)
            if row_lower < lower.shape[0]:
                value += lower[row_lower]
            else:
                errors += 1
            if row_upper < upper.shape[0]:
                value += shifted(upper[row_upper], row_lower)
            else:
                errors += 1
            block[j] = value & ROW_MASK
        rows.append(block)
    return rows, errors


def stage1(plan, spectra):
    """Level-K rows of every sub-band over the spectra given (channels x time, after mask and fill), taking the
    spectra before the first as zero. Returns the rows and the plan errors of one spectrum."""
    rows = init_rows(plan, spectra)
    errors = 0
    for m in range(1, plan.levels + 1):
        rows, level_errors = merge(plan, m, rows)
        errors += level_errors
    return rows, errors


def stage2(plan, rows, active, cache_beats, offset=0, shift=0):
    """Output samples of trials 0..active-1 for one block whose first band-top sample is column 0 of rows.
    Returns (samples [active x T], raw sums, saturations, plan errors)."""
    block = plan.block
    sums = np.zeros((active, block), dtype=np.int64)
    errors = 0
    starts = {}
    for s in range(plan.subbands):
        limit = ((block - 1 + plan.trial_offset(s, active - 1)) >> 3) + 1
        for d in range(active):
            j = plan.trial_row(s, d)
            if j not in starts.setdefault(s, {}):
                starts[s][j] = plan.trial_offset(s, d) >> 3
        for d in range(active):
            j = plan.trial_row(s, d)
            o = plan.trial_offset(s, d)
            if j >= len(rows[s]):
                errors += block
                continue
            low = 8 * starts[s][j]
            high = 8 * min(starts[s][j] + cache_beats, limit)
            positions = o + np.arange(block)
            inside = (positions >= low) & (positions < high) & (positions < rows[s].shape[1])
            errors += int(block - np.count_nonzero(inside))
            values = np.zeros(block, dtype=np.int64)
            values[inside] = rows[s][j][positions[inside]]
            sums[d] += values
    scaled = (sums - offset) >> shift
    saturations = int(np.count_nonzero((scaled < SAMPLE_MIN) | (scaled > SAMPLE_MAX)))
    samples = np.clip(scaled, SAMPLE_MIN, SAMPLE_MAX)
    return samples, sums, saturations, errors


def block_span(plan, active):
    """Spectra a block depends on, counted from its first band-top index: T + A - 1."""
    return plan.block + active - 1


def dedisperse_block(plan, spectra, active, cache_beats, offset=0, shift=0):
    """One block from spectra kT .. kT + T + A - 2 of one beam (channels x (T + A - 1))."""
    rows, _ = stage1(plan, spectra)
    return stage2(plan, rows, active, cache_beats, offset, shift)
