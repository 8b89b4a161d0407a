"""Unscattered pulses for the time-of-arrival target, their run through the model and their match to clusters."""

from dataclasses import dataclass

import numpy as np
from scipy import stats

from .model import MfbModel
from .records import decode_candidate, decode_header
from .registers import ADDRESS
from .stream import block_beats
from .templates import load_bank, make_templates, pulse, to_samples

SIGMA = 100.0
DET = 0x800
SNR_RANGE = (12.0, 49.0)
START = 1 << 20
TRIALS = 16
TARGET = 0.95
TOLERANCE = 0.25


@dataclass
class ArrivalPulse:
    trial: int
    period: int
    arrival: float      # raw samples from the run's first sample
    level: int
    width: int
    snr: float
    start: int = START  # index of the run's first block

    def truth(self):
        """Arrival in raw samples of the stream, as the ToA field counts them."""
        return self.start + self.arrival


def pulse_levels(build):
    # Every level that has a coarser one above it
    return range(build.levels - 1)


def arrival_window(build):
    # 60 to 160 raw samples into a 256-sample block, scaled with the block
    return 60 * build.block // 256, 160 * build.block // 256


def pulses_per_set(build):
    """Half a list, so that a set's own pulses and those carried into it always fit in top-K."""
    return build.K // 2


def make_pulses(build, rng, periods, trials=TRIALS, start=START):
    """Pulses of every period after the first, each in its own trial, no two in neighbouring trials."""
    low, high = arrival_window(build)
    count = min(pulses_per_set(build), (trials + 1) // 2)
    pulses = []
    for period in range(1, periods + 1):
        # Any count of trials - count + 1 places, each moved up by its rank, never neighbours
        places = np.sort(rng.choice(trials - count + 1, count, replace=False))
        for rank, place in enumerate(places):
            trial = int(place) + rank
            level = int(rng.choice(list(pulse_levels(build))))
            arrival = period * build.block + int(rng.integers(low, high)) + float(rng.random())
            pulses.append(ArrivalPulse(trial=trial, period=period, arrival=arrival, level=level,
                                       width=int(rng.integers(2)), snr=float(rng.uniform(*SNR_RANGE)),
                                       start=start))
    return pulses


def make_series(build, pulses, rng, periods, trials=TRIALS):
    """Raw samples of every trial over the seed period, the pulse periods and one more to close them."""
    length = (periods + 2) * build.block
    series = {}
    for trial in range(trials):
        values = rng.normal(0.0, SIGMA, length)
        for item in pulses:
            if item.trial == trial:
                # The pulse is made over its own block and one on either side, which hold all of it
                start = (item.period - 1) * build.block
                values[start:start + 3 * build.block] += pulse(3 * build.block, item.arrival - start, item.snr,
                                                               item.width, 0, item.level, SIGMA)
        series[trial] = to_samples(values)
    return series


def blocks_of(build, series, start=START):
    """(trial, index, samples, first) of every series-block in stream order."""
    periods = len(series[0]) // build.block
    for period in range(periods):
        for trial in sorted(series):
            samples = series[trial][period * build.block:(period + 1) * build.block]
            yield trial, start + period * build.block, samples, period == 0


def configure(model, trials=TRIALS):
    for name, value in (("CTRL", 0x2), ("DET0", DET), ("DET1", DET), ("ACTIVE", 1 | trials << 16),
                        ("RING_SIZE", 1 << 16), ("CTRL", 0x1)):
        assert model.write_reg(ADDRESS[name], value) == "OKAY", name


def run_model(build, series, trials=TRIALS):
    """Lists of the model for one beam's series, each a list of records with the header first."""
    model = MfbModel(build)
    load_bank(model, make_templates(build))
    configure(model, trials)
    for trial, index, samples, first in blocks_of(build, series):
        for beat in block_beats(0, trial, index, samples, first=first):
            model.push_beat(*beat)
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY"
    model.flush()
    return model.lists


def candidates(lists):
    return [decode_candidate(record) for records in lists for record in records[1:]]


def discarded(lists):
    return sum(decode_header(records[0])["discarded"] for records in lists)


def match(build, item, found):
    """The brightest cluster whose trials hold the pulse's and whose ToA lies within a level filter of it."""
    reach = build.taps << item.level
    near = [candidate for candidate in found if candidate["trial_lo"] <= item.trial <= candidate["trial_hi"]
            and abs(candidate["toa"] / 16.0 - item.truth()) < reach]
    return max(near, key=lambda candidate: candidate["snr"]) if near else None


def level_error(item, candidate):
    """ToA error in samples of the pulse's own level, None when no cluster was found."""
    if candidate is None:
        return None
    return abs(candidate["toa"] / 16.0 - item.truth()) / (1 << item.level)


def within(error):
    return error is not None and error <= TOLERANCE


def interval(good, total, confidence=0.95):
    """Two-sided exact (Clopper-Pearson) interval of a binomial share."""
    if total == 0:
        return 0.0, 1.0
    result = stats.binomtest(good, total).proportion_ci(confidence_level=confidence, method="exact")
    return result.low, result.high


def measure(build, seed, runs, periods, run_lists=None):
    """Pulses, their clusters and errors over several runs of one beam, each run with its own seed period.

    run_lists(build, series) gives a run's lists, the model by default.
    """
    rng = np.random.default_rng(seed)
    run_lists = run_lists or run_model
    rows = []
    lost = 0
    for _ in range(runs):
        pulses = make_pulses(build, rng, periods)
        series = make_series(build, pulses, rng, periods)
        lists = run_lists(build, series)
        lost += discarded(lists)
        found = candidates(lists)
        for item in pulses:
            candidate = match(build, item, found)
            rows.append((item, candidate, level_error(item, candidate)))
    return rows, lost


def summary(rows):
    good = sum(1 for _, _, error in rows if within(error))
    low, high = interval(good, len(rows))
    return good, len(rows), low, high


def miss_table(rows):
    """Misses by the pulse's level and width and the reporting level, with the unreported ones apart."""
    table = {}
    for item, candidate, error in rows:
        if within(error):
            continue
        key = (item.level, item.width, None if candidate is None else candidate["level"])
        table[key] = table.get(key, 0) + 1
    return table
