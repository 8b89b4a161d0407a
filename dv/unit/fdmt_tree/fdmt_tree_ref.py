"""Stage-1 rows of the FDMT front end, from the plan arithmetic and row rules of the specification.

The plan is made from the band edges with exact fractions. The rows follow the specification's
sums, with every operand that a plan error or a row capacity makes zero, and with the outcome of the
tree's own stores where the specification leaves the values of old spectra open: a delayed operand
is known only when the beam's ring slot still holds the spectrum it names, and an initialization
row only when the beam's last spectra through the tree are the ones it names.
"""

import re
from dataclasses import dataclass
from fractions import Fraction
from pathlib import Path

ROW_MASK = 0xFFFF


def read_build(name):
    """Sizes and capacities of one build, read from its include file"""
    text = (Path(__file__).resolve().parents[3] / "rtl" / name / "mfb_fdmt_build.vh").read_text()
    sizes = {key: int(value) for key, value in re.findall(r"localparam (\w+) = (\d+);", text)}
    fields = {}
    for key, body in re.findall(r"localparam \[\d+:0\] (\w+) = \{([^}]*)\};", text):
        values = [int(value) for value in re.findall(r"16'd(\d+)", body)]
        fields[key] = list(reversed(values))
    return Build(beams=sizes["FDMT_BEAMS"], channels=sizes["FDMT_CHANNELS"], trials=sizes["FDMT_TRIALS"],
                 block=sizes["FDMT_BLOCK"], levels=sizes["FDMT_LEVELS"], init_max=sizes["FDMT_INIT_MAX"],
                 rows_cap=fields["FDMT_ROWS_CAP"], shift_cap=fields["FDMT_SHIFT_CAP"],
                 upper_cap=fields["FDMT_UPPER_CAP"], lower_cap=fields["FDMT_LOWER_CAP"])


@dataclass
class Build:
    beams: int
    channels: int
    trials: int
    block: int
    levels: int
    init_max: int
    rows_cap: list
    shift_cap: list
    upper_cap: list
    lower_cap: list


def q16(value):
    return (65536 * value.numerator + value.denominator // 2) // value.denominator


def apply_q16(number, ratio):
    return (number * ratio + 32768) >> 16


def delay(a, b, top, channels):
    """Normalized dispersion delay across the span between edges a < b"""
    fa, fb, bottom = top - a, top - b, top - channels
    return Fraction((fa * fa - fb * fb) * top * top * bottom * bottom,
                    fa * fa * fb * fb * (top * top - bottom * bottom))


@dataclass
class Plan:
    init_rows: list
    ratio: dict
    rows: dict

    def entries(self, levels):
        """Plan port writes as (table, entry, data)"""
        writes = [(0, channel, count) for channel, count in enumerate(self.init_rows)]
        for level in range(1, levels + 1):
            for band, ratio in enumerate(self.ratio[level]):
                writes.append((level, band, ratio | (self.rows[level][band] << 17)))
        return writes


def make_plan(build, top, trials=None):
    """Plan of the band whose top is F = top channel widths, for the given trials"""
    channels, levels = build.channels, build.levels
    trials = build.trials if trials is None else trials
    bands = channels >> levels
    row_ratio = [q16(delay(s << levels, (s + 1) << levels, top, channels)) for s in range(bands)]
    rows = {levels: [apply_q16(trials - 1, row_ratio[s]) + 1 for s in range(bands)]}
    ratio = {}
    for level in range(levels, 0, -1):
        count = channels >> level
        ratio[level] = []
        below = [0] * (2 * count)
        for band in range(count):
            a = band << level
            c = a + (1 << (level - 1))
            b = a + (1 << level)
            share = q16(delay(c, b, top, channels) / delay(a, b, top, channels))
            ratio[level].append(share)
            top_row = rows[level][band] - 1
            lower = apply_q16(top_row, share)
            below[2 * band + 1] = lower + 1
            below[2 * band] = top_row - lower + 1
        rows[level - 1] = below
    return Plan(init_rows=rows[0], ratio=ratio, rows=rows)


class BeamState:
    def __init__(self, levels):
        self.recent = []
        self.history = {}
        self.rings = {level: {} for level in range(1, levels + 1)}


class TreeRef:
    def __init__(self, build, plan):
        self.build = build
        self.plan = plan
        self.beams = [BeamState(build.levels) for _ in range(build.beams)]
        self.plan_errors = 0

    def clamp_init(self, count):
        return 1 if count == 0 else min(count, self.build.init_max)

    def spectrum(self, beam, index, values):
        """Level-K rows of one spectrum in output order, None where an operand is not known"""
        build, plan = self.build, self.plan
        state = self.beams[beam]

        # Initialization rows from the beam's last spectra through the tree
        level_rows = []
        for channel in range(build.channels):
            count = self.clamp_init(plan.init_rows[channel])
            rows = []
            total = 0
            for j in range(count):
                if j == 0:
                    term = values[channel]
                elif j - 1 < len(state.recent) and state.recent[j - 1] == index - j:
                    term = state.history[channel][j - 1]
                else:
                    term = None
                total = None if total is None or term is None else total + term
                rows.append(None if total is None else total & ROW_MASK)
            level_rows.append(rows)
        for channel in range(build.channels):
            state.history[channel] = [values[channel]] + state.history.get(channel, [0, 0, 0])[:build.init_max - 2]
        state.recent = [index] + state.recent[:build.init_max - 2]

        for level in range(1, build.levels + 1):
            level_rows = self.merge(state, level, index, level_rows)
        return [value for rows in level_rows for value in rows]

    def merge(self, state, level, index, source):
        build, plan = self.build, self.plan
        rows_cap = build.rows_cap[level - 1]
        upper_cap, lower_cap = build.upper_cap[level], build.lower_cap[level]
        slots = build.shift_cap[level]

        # What the write side keeps: the buffer's lower rows and the ring slot's upper rows
        kept_lower = {}
        kept_upper = {}
        number = lower_count = upper_count = 0
        for band, rows in enumerate(source):
            for value in rows:
                kept = number < rows_cap
                if band % 2 and kept and lower_count < lower_cap:
                    kept_lower[lower_count] = value
                    lower_count += 1
                elif not band % 2 and kept and upper_count < upper_cap:
                    kept_upper[upper_count] = value
                    upper_count += 1
                number += kept
        state.rings[level][index % slots] = (index, kept_upper)

        operand = (lambda count: self.clamp_init(count)) if level == 1 else (lambda count: max(count, 1))
        counts = plan.init_rows if level == 1 else plan.rows[level - 1]
        result = []
        lower_base = upper_base = number_base = 0
        for band in range(build.channels >> level):
            ratio = plan.ratio[level][band]
            count = max(plan.rows[level][band], 1)
            upper_rows = operand(counts[2 * band])
            lower_rows = operand(counts[2 * band + 1])
            rows = []
            for j in range(count):
                split = apply_q16(j, ratio)
                rest = j - split
                lower_ok = split < lower_rows and lower_base + split < lower_cap and \
                    number_base + upper_rows + split < rows_cap
                upper_ok = 0 <= rest < upper_rows and split <= slots - 2 and upper_base + rest < upper_cap and \
                    number_base + rest < rows_cap
                if not (lower_ok and upper_ok):
                    self.plan_errors += 1
                lower = kept_lower.get(lower_base + split) if lower_ok else 0
                upper = 0
                if upper_ok:
                    held_index, held = state.rings[level].get((index - split) % slots, (None, {}))
                    upper = held.get(upper_base + rest) if held_index == index - split else None
                rows.append(None if lower is None or upper is None else (lower + upper) & ROW_MASK)
            result.append(rows)
            lower_base += lower_rows
            upper_base += upper_rows
            number_base += upper_rows + lower_rows
        return result
