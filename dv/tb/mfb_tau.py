"""Pulses on the tau grid over whole series, their clusters at the ports, and the tau tables printed from them."""

import itertools
import math
import time

import numpy as np
from mfb_model import ADDRESS, MfbModel, decode_candidate, decode_header, load_bank, make_templates
from mfb_model.stream import block_beats
from mfb_model.templates import pulse as pulse_shape

from mfb_bench import Bench
from mfb_stimulus import INT16_MAX, Block, Pulse, quantize

SIGMA = 24.0
PHASES = (0.0, 0.25, 0.5, 0.75)
TARGET = 0.90
START = 1 << 20
LINK = 16

# S/N bands of the tables. No template saturates below S/N 128 and some do above it, so the last band is printed
# without a target.
BANDS = ((15.0, 20.0), (20.0, 30.0), (30.0, 50.0), (50.0, 128.0), (128.0, 256.0))
SATURATION_SNR = 128.0

# A pulse is built over this many blocks around its own, which holds the longest tail to well under a raw LSB
PULSE_BLOCKS = 4


def measure_groups(build, scattered):
    """The long run: scattered pulses below the saturation edge, a quarter as many above it, and half as many
    unscattered ones."""
    states = range(1, build.tau_states)
    return [(scattered, states, BANDS[:-1]), (scattered // 4, states, BANDS[-1:]), (scattered // 2, [0], BANDS)]


def band_name(band):
    low, high = band
    return f"{low:.0f}-{high:.0f}" if high <= SATURATION_SNR else f"above {low:.0f}"


def band_of(snr):
    for band in BANDS:
        if band[0] <= snr < band[1]:
            return band
    return None


class TauPlan:
    """Pulses stratified over level, width, tau state, sub-sample phase and S/N band, placed on whole series.

    Pulses on one trial are kept two filter lengths of their levels apart, so that no pulse reaches into
    another's filter window. Pulses on adjacent trials only need to stay clear of each other's clusters, which
    are far shorter than a filter. A block set takes at most per_set pulses of a beam, so that top-K keeps every
    one of them.
    """

    def __init__(self, build, seed, groups, beams=1, trials=8, levels=None, per_set=None):
        self.build = build
        self.rng = np.random.default_rng(seed)
        self.beams = beams
        self.trials = trials
        self.per_set = build.K - 2 if per_set is None else per_set
        levels = range(build.levels) if levels is None else levels

        # Each group is a count, tau states and S/N bands. Its pulses take every level, width and state in turn,
        # with the phase drawn and the bands in turn.
        combos = []
        for count, states, bands in groups:
            base = list(itertools.product(levels, (0, 1), states))
            group = []
            while len(group) < count:
                self.rng.shuffle(base)
                group += base
            combos += [(level, width, state, PHASES[int(self.rng.integers(len(PHASES)))], bands[number % len(bands)])
                       for number, (level, width, state) in enumerate(group[:count])]
        self.rng.shuffle(combos)
        self.pulses = []
        self.place(combos)

    def place(self, combos):
        build = self.build
        series = [(beam, trial) for beam in range(self.beams) for trial in range(self.trials)]
        # the first block seeds the statistics and the second settles them
        cursor = {key: 2 * build.block for key in series}
        starts = {key: [] for key in series}
        per_set = {}
        for level, width, state, phase, band in combos:
            scale = 1 << level
            clear = build.taps * scale
            reach = build.taps * scale // 2 + 2 * LINK
            beam, trial = min(series, key=lambda key: (cursor[key], key))
            start = -(-(cursor[beam, trial] + clear) // scale) * scale
            start += int(self.rng.integers(0, 4)) * scale

            # clear of the clusters on the adjacent trials, and room in the list of every set it may close in
            neighbours = [entry for other in (trial - 1, trial + 1) for entry in starts.get((beam, other), [])]
            carry = LINK + ((build.taps - 1) << min(level + 2, build.levels - 1))
            while True:
                near = [other + other_reach for other, other_reach in neighbours
                        if abs(start - other) < reach + other_reach]
                sets = range(start // build.block, (start + carry) // build.block + 1)
                full = [period for period in sets if per_set.get((beam, period), 0) >= self.per_set]
                if near:
                    start = -(-(max(near) + reach) // scale) * scale
                elif full:
                    start = (max(full) + 1) * build.block
                else:
                    break
            for period in sets:
                per_set[beam, period] = per_set.get((beam, period), 0) + 1

            arrival = start + (scale - 1) / 2.0 + phase * scale
            snr = float(self.rng.uniform(*band))
            self.pulses.append(Pulse(beam, trial, START, arrival, level, width, state, snr))
            starts[beam, trial].append((start, reach))
            cursor[beam, trial] = start + clear

        # two more periods, so that the last pulse's clusters close in a set of their own
        self.periods = 2 + max(cursor.values()) // build.block + 1

    def blocks(self):
        """Every block of every period, beam and trial, with noise and the pulses added over whole series."""
        build = self.build
        length = self.periods * build.block
        span = PULSE_BLOCKS * build.block
        series = {}
        for beam in range(self.beams):
            for trial in range(self.trials):
                values = self.rng.normal(0.0, SIGMA, length)
                for item in self.pulses:
                    if (item.beam, item.trial) != (beam, trial):
                        continue
                    first = max(0, (int(item.arrival) // build.block - 1) * build.block)
                    last = min(length, first + span)
                    values[first:last] += pulse_shape(last - first, item.arrival - first, item.snr, item.width,
                                                      build.taus[item.tau_state], item.level, SIGMA)
                samples = quantize(values)
                assert np.max(np.abs(samples)) < INT16_MAX, f"beam {beam} trial {trial} clips at the input"
                series[beam, trial] = samples
        out = []
        for period in range(self.periods):
            for beam in range(self.beams):
                for trial in range(self.trials):
                    samples = series[beam, trial][period * build.block:(period + 1) * build.block]
                    out.append(Block(beam, trial, START + period * build.block, samples, first=period == 0))
        return out


def candidates(lists):
    out = []
    for records in lists:
        header = decode_header(records[0])
        for record in records[1:]:
            fields = decode_candidate(record)
            fields["list_index"] = header["index"]
            out.append(fields)
    return out


def match(build, item, found):
    """The reported cluster nearest the pulse whose trials include the pulse's trial."""
    truth = item.index + item.arrival
    reach = 2 * build.taps << item.level
    near = [c for c in found if c["beam"] == item.beam and c["trial_lo"] <= item.trial <= c["trial_hi"]
            and abs(c["toa"] / 16.0 - truth) < reach]
    return min(near, key=lambda c: abs(c["toa"] / 16.0 - truth)) if near else None


def injected_log2(build, item):
    return None if item.tau_state == 0 else item.level + build.tau_log2(item.tau_state)


def reported_log2(build, candidate):
    """Log2 of the reported tau in raw samples, or None for an unscattered report.

    The record gives the tau state and the level of the cluster's tau holder, so the tau is the state's tau on that
    level.
    """
    if candidate["tau_state"] == 0:
        return None
    return candidate["tau_level"] + build.tau_log2(candidate["tau_state"])


class TauTally:
    """Injected against reported tau, by tau state and level, by S/N band, and the misses."""

    def __init__(self, build, plan, lists):
        self.build = build
        found = candidates(lists)
        self.rows = []
        for item in plan.pulses:
            candidate = match(build, item, found)
            reported = None if candidate is None else reported_log2(build, candidate)
            self.rows.append((item, candidate, reported))

    def scattered(self, band=None, below_edge=True):
        return [(item, candidate, reported) for item, candidate, reported in self.rows
                if item.tau_state and (band is None or band_of(item.snr) == band)
                and (not below_edge or item.snr < SATURATION_SNR)]

    def right(self, rows):
        return sum(1 for item, candidate, reported in rows
                   if candidate is not None and reported == injected_log2(self.build, item))

    def share(self, band=None):
        rows = self.scattered(band, below_edge=band is None)
        return self.right(rows), len(rows)

    def misses(self):
        out = []
        for item, candidate, reported in self.rows:
            label = (f"beam {item.beam} trial {item.trial} arrival {item.arrival:.2f} level {item.level} "
                     f"width {item.width} tau state {item.tau_state} S/N {item.snr:.1f}")
            if candidate is None:
                out.append(f"not reported: {label}")
            elif item.tau_state and reported != injected_log2(self.build, item):
                out.append(f"tau {tau_text(reported)} (state {candidate['tau_state']} at level "
                           f"{candidate['tau_level']}, tau8 {candidate['tau8']}), best member at level "
                           f"{candidate['level']} template {candidate['template']}: {label}")
        return out

    def lines(self, title):
        """The tables as printed lines: injected against reported tau, the share by band, the unscattered row."""
        build = self.build
        most = build.levels - 1 + build.tau_log2(build.tau_states - 1)
        columns = [None] + list(range(most + 1))
        lines = [title, "injected tau against reported tau in raw samples (pulses of every S/N band)"]
        heading = f"{'state':>5} {'level':>5} {'tau':>5} {'pulses':>6} " + " ".join(
            f"{tau_text(column):>5}" for column in columns) + f" {'lost':>5}"
        lines.append(heading)
        for state in range(build.tau_states):
            for level in range(build.levels):
                rows = [row for row in self.rows if (row[0].tau_state, row[0].level) == (state, level)]
                if not rows:
                    continue
                counts = [sum(1 for _, candidate, reported in rows if candidate is not None and reported == column)
                          for column in columns]
                lost = sum(1 for _, candidate, _ in rows if candidate is None)
                injected = injected_log2(build, rows[0][0])
                lines.append(f"{state:>5} {level:>5} {tau_text(injected):>5} {len(rows):>6} "
                             + " ".join(f"{count:>5}" for count in counts) + f" {lost:>5}")

        lines.append("scattered pulses with the injected tau by S/N band, the share's binomial standard error, and the "
                     "number of errors between the share and the target")
        lines.append(f"{'band':>10} {'right':>6} {'pulses':>6} {'share':>7} {'error':>6} {'away':>5} {'target':>7}  "
                     "result")
        below = (BANDS[0][0], SATURATION_SNR)
        for band in list(BANDS) + [below]:
            good, total = self.share(None if band == below else band)
            if not total:
                continue
            share = good / total
            error = standard_error(share, total)
            away = f"{abs(share - TARGET) / error:5.1f}" if error else "    -"
            if band[1] <= SATURATION_SNR:
                result = "met" if good >= TARGET * total else "MISSED"
                target = f"{TARGET:.0%}"
            else:
                result, target = "above the saturation edge, no target", "-"
            lines.append(f"{band_name(band):>10} {good:>6} {total:>6} {share:>7.1%} {error:>6.1%} {away} {target:>7}  "
                         f"{result}")
        plain = [(candidate, reported) for item, candidate, reported in self.rows
                 if item.tau_state == 0 and candidate is not None]
        if plain:
            none = sum(1 for _, reported in plain if reported is None)
            lines.append(f"unscattered pulses reported with no tau: {none} of {len(plain)} ({none / len(plain):.1%}, "
                         "no target)")
        return lines


def tau_text(log2):
    return "none" if log2 is None else str(1 << log2)


def standard_error(rate, count):
    return math.sqrt(rate * (1.0 - rate) / count)


async def run_plan(dut, seed, plan):
    """Send the plan's blocks, compare every list with the model, and tally the clusters at the ports."""
    began = time.monotonic()
    bench = Bench(dut, seed=seed, stream_pause=0.0, trigger_ready=1.0)
    await bench.start(beams=plan.beams, trials=plan.trials)
    await bench.enable()
    await bench.run(plan.blocks())
    await bench.finish()
    tally = TauTally(bench.build, plan, bench.driver.lists)
    bench.env.log.info("%d pulses over %d periods of %d series in %.0f s of wall time", len(plan.pulses),
                       plan.periods, plan.beams * plan.trials, time.monotonic() - began)
    return bench, tally


def model_tally(build, plan):
    """The plan's pulses through the reference model alone, programmed as the bench programs the block."""
    model = MfbModel(build)
    bank = make_templates(build)
    load_bank(model, bank)
    assert model.write_reg(ADDRESS["CTRL"], 0x2) == "OKAY", "swap"
    load_bank(model, bank)
    for name, value in (("ACTIVE", plan.beams | plan.trials << 16), ("RING_SIZE", 1 << 16), ("CTRL", 0x1)):
        assert model.write_reg(ADDRESS[name], value) == "OKAY", name
    for block in plan.blocks():
        for beat in block_beats(block.beam, block.trial, block.index, block.samples, first=block.first):
            model.push_beat(*beat)
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY", "disable"
    model.flush()
    return TauTally(build, plan, model.lists)


def tau_plan(build, seed, count, measure, **placement):
    """Scattered pulses below the saturation edge, or the long run's groups."""
    if measure:
        return TauPlan(build, seed, measure_groups(build, count), **placement)
    return TauPlan(build, seed, [(count, range(1, build.tau_states), BANDS[:-1])], **placement)


async def check_tau_lists(dut, build, seed, count, measure, **placement):
    """The plan's pulses on the block: every list and trigger equals the model's. The tau tables of the clusters
    at the ports are printed, and the tau target is left to check_tau_choice."""
    plan = tau_plan(build, seed, count, measure, **placement)
    bench, tally = await run_plan(dut, seed, plan)
    assert bench.build == build, f"the test is written for the {build.name} build"
    report(bench.env.log, tally.lines(f"tau, {build.name} build, top level"), tally.misses())
    _, total = tally.share()
    assert total >= count, f"only {total} scattered pulses below the saturation edge were injected"


def check_tau_choice(log, build, seed, count, measure, **placement):
    """The tau target in every S/N band below the saturation edge, on the plan's pulses through the model alone.
    The same plan on the block is check_tau_lists, whose lists must equal the model's, so with the same seed and
    count the share is also the block's."""
    began = time.monotonic()
    plan = tau_plan(build, seed, count, measure, **placement)
    tally = model_tally(build, plan)
    log.info("%d pulses through the model alone in %.0f s of wall time", len(plan.pulses), time.monotonic() - began)
    report(log, tally.lines(f"tau, {build.name} build, reference model"), [])

    good, total = tally.share()
    assert total >= count, f"only {total} scattered pulses below the saturation edge were injected"
    missed = []
    for band in BANDS[:-1]:
        right, pulses = tally.share(band)
        if right < TARGET * pulses:
            missed.append(f"{right} of {pulses} at S/N {band_name(band)}")
    assert good >= TARGET * total and not missed, f"tau target missed: {good} of {total}; " + ", ".join(missed)


def report(log, lines, misses):
    # Every line carries a marker, so that the long run can print the tables from the log
    for line in lines:
        log.info("MEASURE %s", line)
    if misses:
        log.info("MEASURE misses:")
        for line in misses:
            log.info("MEASURE   %s", line)
