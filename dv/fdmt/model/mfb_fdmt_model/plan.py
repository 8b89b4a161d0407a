"""Plan generator: every table of the front end from the band edges, in exact integer arithmetic."""

from dataclasses import dataclass, field
from fractions import Fraction

Q16_ONE = 1 << 16
HALF = 1 << 15

# Plan tables as the register window numbers them
TABLE_INIT = 0
TABLE_ROW = 8
TABLE_OFFSET = 9


def q16(value):
    """Round half up of 65536 x for a non-negative rational x."""
    value = Fraction(value)
    return (Q16_ONE * value.numerator + value.denominator // 2) // value.denominator


def delay(top, channels, low, high):
    """Normalized f^-2 delay between edges low < high of a band whose edges are top - e, e = 0..channels."""
    a = top - low
    b = top - high
    bottom = top - channels
    return Fraction((a * a - b * b) * top * top * bottom * bottom, a * a * b * b * (top * top - bottom * bottom))


def scaled(d, ratio):
    """Row or offset of trial d at a Q16 ratio, rounded half up."""
    return (d * ratio + HALF) >> 16


@dataclass
class Plan:
    channels: int
    trials: int
    levels: int
    block: int
    top: int
    init_rows: list
    merge_ratio: list  # merge_ratio[m][s], m = 1..levels (index 0 unused)
    rows: list  # rows[m][s], m = 0..levels
    row_ratio: list  # J_s
    offset_ratio: list  # O_s
    window: int = 0
    windows: dict = field(default_factory=dict)

    @property
    def subbands(self):
        return self.channels >> self.levels

    @property
    def totals(self):
        return [sum(level) for level in self.rows]

    def trial_row(self, s, d):
        return scaled(d, self.row_ratio[s])

    def trial_offset(self, s, d):
        return scaled(d, self.offset_ratio[s])

    def split(self, m, s, j):
        """Operand rows of output row j of sub-band s at level m: (lower row, upper row), also the upper shift."""
        lower = scaled(j, self.merge_ratio[m][s])
        return lower, j - lower

    def entries(self):
        """Register window contents: {table: [entry words]}."""
        tables = {TABLE_INIT: list(self.init_rows)}
        for m in range(1, self.levels + 1):
            tables[m] = [ratio | rows << 17 for ratio, rows in zip(self.merge_ratio[m], self.rows[m])]
        tables[TABLE_ROW] = list(self.row_ratio)
        tables[TABLE_OFFSET] = list(self.offset_ratio)
        return tables

    @classmethod
    def from_entries(cls, channels, trials, levels, block, tables, window):
        """Plan as loaded through the register window, for a model run with a plan that software wrote."""
        rows = [[value & 0x7 for value in tables[TABLE_INIT]]]
        merge_ratio = [[]]
        for m in range(1, levels + 1):
            merge_ratio.append([value & 0x1FFFF for value in tables[m]])
            rows.append([value >> 17 & 0x7FF for value in tables[m]])
        plan = cls(channels, trials, levels, block, 0, rows[0], merge_ratio, rows,
                   [value & 0x1FFFF for value in tables[TABLE_ROW]],
                   [value & 0x1FFFF for value in tables[TABLE_OFFSET]])
        plan.window = window
        return plan


def make_plan(channels, trials, levels, block, top):
    """The plan for N_f channels, N_d trials, K levels on chip, blocks of T and band top F."""
    subbands = channels >> levels
    width = 1 << levels

    # Stage-2 ratios and the level-K row counts
    row_ratio = [q16(delay(top, channels, s * width, (s + 1) * width)) for s in range(subbands)]
    offset_ratio = [q16(delay(top, channels, 0, (s + 1) * width)) for s in range(subbands)]
    rows = [None] * (levels + 1)
    rows[levels] = [scaled(trials - 1, ratio) + 1 for ratio in row_ratio]

    # Merge levels, top-down
    merge_ratio = [[] for _ in range(levels + 1)]
    for m in range(levels, 0, -1):
        span = 1 << m
        half = span >> 1
        count = channels >> m
        merge_ratio[m] = [q16(delay(top, channels, s * span + half, (s + 1) * span)
                              / delay(top, channels, s * span, (s + 1) * span)) for s in range(count)]
        below = [0] * (2 * count)
        for s in range(count):
            j = rows[m][s] - 1
            lower = scaled(j, merge_ratio[m][s])
            below[2 * s + 1] = lower + 1
            below[2 * s] = j - lower + 1
        rows[m - 1] = below

    plan = Plan(channels, trials, levels, block, top, list(rows[0]), merge_ratio, rows, row_ratio, offset_ratio)
    plan.windows = stage2_windows(plan, trials)
    plan.window = max(plan.windows.values())
    return plan


def stage2_windows(plan, active):
    """Beats fetched for every (sub-band, row) used by trials 0..active-1, from the beat of the row's first
    trial's offset to the beat of its last trial's offset plus T - 1, cut at the block's furthest beat."""
    furthest = {}
    windows = {}
    for s in range(plan.subbands):
        limit = (plan.block - 1 + plan.trial_offset(s, active - 1)) >> 3
        first = {}
        last = {}
        for d in range(active):
            j = plan.trial_row(s, d)
            first.setdefault(j, d)
            last[j] = d
        for j in first:
            start = plan.trial_offset(s, first[j]) >> 3
            end = min((plan.block - 1 + plan.trial_offset(s, last[j])) >> 3, limit)
            windows[(s, j)] = end - start + 1
        furthest[s] = limit
    return windows


def first_trial(plan, s, j, active):
    """First trial of the active ones that uses row j of sub-band s, or None."""
    for d in range(active):
        if plan.trial_row(s, d) == j:
            return d
    return None


def row_sample_bound(plan):
    """Largest value any row can take with 8-bit inputs: row j at level m sums 2^m + j samples."""
    return max(255 * ((1 << m) + rows - 1) for m, level in enumerate(plan.rows) for rows in level)


def capacities(channels, trials, levels, block, tops):
    """Most rows per level, most window beats and most init rows over the band tops given."""
    rows = [0] * (levels + 1)
    window = 0
    init = 0
    bound = 0
    for top in tops:
        plan = make_plan(channels, trials, levels, block, top)
        rows = [max(old, new) for old, new in zip(rows, plan.totals)]
        window = max(window, plan.window)
        init = max(init, max(plan.init_rows))
        bound = max(bound, row_sample_bound(plan))
    return {"rows": rows, "window": window, "init": init, "row_bound": bound}
