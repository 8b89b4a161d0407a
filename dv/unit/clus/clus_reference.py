"""Reference clustering, written from the Clustering and Top-K sections of the interface specification."""

import os
import re
from pathlib import Path

from mfb_model import records as layout

ROOT = Path(__file__).resolve().parents[3]
MASK32 = (1 << 32) - 1


def _evaluate(expression, values):
    expression = re.sub(
        r"(\d+)'([hdb])([0-9a-fA-F_]+)",
        lambda match: str(int(match.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(2)])),
        expression,
    )
    try:
        return eval(expression, {"__builtins__": {}}, dict(values))
    except (NameError, SyntaxError, TypeError):
        return None


def read_localparams(build="small"):
    """Localparams of the shared include files, so the test follows the field positions."""
    values = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for path in (ROOT / "rtl" / build / "mfb_build.vh", ROOT / "rtl" / "include" / "mfb_defs.vh"):
        text = re.sub(r"//[^\n]*", "", path.read_text())
        for name, expression in pattern.findall(text):
            values[name] = _evaluate(expression, values)
    return values


P = read_localparams(os.environ.get("MFB_BUILD", "small"))


def use_build(build):
    """Switches the sizes, in place, to those of the build under test."""
    P.clear()
    P.update(read_localparams(build))


def s32(value):
    value &= MASK32
    return value - (1 << 32) if value & (1 << 31) else value


def lower_time(first, second):
    return first if s32(first - second) <= 0 else second


def higher_time(first, second):
    return first if s32(first - second) >= 0 else second


class Candidate:
    def __init__(self, trial, level, toa, snr, tmpl=0, taus=0, tau8=0, gap=0, sat=0):
        self.trial = trial
        self.level = level
        self.toa = toa & ((1 << P["MFB_TOA_W"]) - 1)
        self.snr = snr
        self.tmpl = tmpl
        self.taus = taus
        self.tau8 = tau8
        self.gap = gap
        self.sat = sat

    @property
    def time(self):
        return (self.toa >> 4) & MASK32

    def key(self):
        # higher S/N, then lower ToA, trial, level and template
        return (self.snr, -self.toa, -self.trial, -self.level, -self.tmpl)

    def tau_class(self):
        # 2 when the tau state has the grid on both sides (or the level range ends there), 1 at an open edge
        if self.taus == 0:
            return 0
        below = self.taus > 1 or self.level == 0
        above = self.taus < P["MFB_TAU_STATES"] - 1 or self.level == P["MFB_LEVELS"] - 1
        return 2 if below and above else 1

    def tau_key(self):
        # the tau holder order: class, S/N, then lower tau8, tau state and level
        tau8 = self.tau8 - 256 if self.tau8 & 0x80 else self.tau8
        return (self.tau_class(), self.snr, -tau8, -self.taus, -self.level)


def record_size():
    """Log words a block set may take: one per trial of a beam, and at least 256."""
    return max(256, P["MFB_TRIALS"])


def hull(first, second):
    if first is None:
        return second
    if second is None:
        return first
    return (lower_time(first[0], second[0]), higher_time(first[1], second[1]))


def near_end(block_end, time, level, link):
    shift = min(level + 1, P["MFB_LEVELS"] - 1)
    return s32(block_end - time) <= link + ((P["MFB_TAPS"] - 1) << shift)


def in_reach(block_end, time, link):
    return s32(block_end - time) <= link + ((P["MFB_TAPS"] - 1) << (P["MFB_LEVELS"] - 1))


class Cluster:
    """An open cluster with its members' time extent per trial and its recorded members."""

    def __init__(self):
        self.best = None
        self.tau = None
        self.count = 0
        self.trial_lo = self.trial_hi = None
        self.level_lo = self.level_hi = None
        self.time_lo = self.time_hi = None
        self.extents = {}      # trial -> extent of the members that joined in the current set
        self.brought = {}      # trial -> extent of the recorded members brought from the previous set
        self.recorded = []     # (trial, time) of the members recorded in the current set
        self.worded = set()    # trials for which the entry holds a log word
        self.incomplete = False
        self.carried = False
        self.saturated = False

    @classmethod
    def of(cls, candidate):
        cluster = cls()
        cluster.best = candidate
        cluster.tau = candidate
        cluster.count = 1
        cluster.trial_lo = cluster.trial_hi = candidate.trial
        cluster.level_lo = cluster.level_hi = candidate.level
        cluster.time_lo = cluster.time_hi = candidate.time
        cluster.extents = {candidate.trial: (candidate.time, candidate.time)}
        cluster.saturated = bool(candidate.sat)
        return cluster

    def last_trial(self):
        return max(list(self.extents) + list(self.brought))

    def extent(self, trial):
        return hull(self.extents.get(trial), self.brought.get(trial))

    def links(self, candidate, link):
        if not self.level_lo - 1 <= candidate.level <= self.level_hi + 1:
            return False
        x = candidate.time
        for trial in (candidate.trial - 1, candidate.trial, candidate.trial + 1):
            extent = self.extent(trial)
            if extent is not None and s32(x - extent[0]) >= -link and s32(x - extent[1]) <= link:
                return True
        return False

    def absorb(self, other):
        if other.best.key() > self.best.key():
            self.best = other.best
        if other.tau.tau_key() > self.tau.tau_key():
            self.tau = other.tau
        self.count = min(self.count + other.count, 0xFFFF)
        self.trial_lo = min(self.trial_lo, other.trial_lo)
        self.trial_hi = max(self.trial_hi, other.trial_hi)
        self.level_lo = min(self.level_lo, other.level_lo)
        self.level_hi = max(self.level_hi, other.level_hi)
        self.time_lo = lower_time(self.time_lo, other.time_lo)
        self.time_hi = higher_time(self.time_hi, other.time_hi)
        for trial, extent in other.extents.items():
            self.extents[trial] = hull(self.extents.get(trial), extent)
        for trial, extent in other.brought.items():
            self.brought[trial] = hull(self.brought.get(trial), extent)
        self.recorded += other.recorded
        self.worded |= other.worded
        self.incomplete |= other.incomplete
        self.carried |= other.carried
        self.saturated |= other.saturated

    def carried_copy(self):
        cluster = Cluster()
        cluster.best = self.best
        cluster.tau = self.tau
        cluster.count = self.count
        cluster.trial_lo, cluster.trial_hi = self.trial_lo, self.trial_hi
        cluster.level_lo, cluster.level_hi = self.level_lo, self.level_hi
        cluster.time_lo, cluster.time_hi = self.time_lo, self.time_hi
        cluster.carried = True
        cluster.saturated = self.saturated
        for trial, time in self.recorded:
            cluster.brought[trial] = hull(cluster.brought.get(trial), (time, time))
        return cluster


def candidate_record(cluster, beam, forced):
    best = cluster.best
    return layout.candidate_record(
        toa=best.toa, snr=best.snr, level=best.level, template=best.tmpl, tau_state=cluster.tau.taus,
        tau8=cluster.tau.tau8, tau_level=cluster.tau.level, trial=best.trial, beam=beam, gap=best.gap,
        carried=int(cluster.carried), forced=int(forced), saturated=int(cluster.saturated), members=cluster.count,
        trial_lo=cluster.trial_lo, trial_hi=cluster.trial_hi, level_lo=cluster.level_lo, level_hi=cluster.level_hi,
        span=(cluster.time_hi - cluster.time_lo) & MASK32)


class BlockSet:
    def __init__(self, beam, index, bank, link, broken=False, gap=False, flush=False):
        self.beam = beam
        self.index = index
        self.bank = bank
        self.link = link
        self.broken = broken
        self.gap = gap
        self.flush = flush
        self.closed = 0
        self.forced = 0

    def header(self):
        return layout.header_record(
            index=self.index, beam=self.beam, closed=min(self.closed, 0xFFFF), forced=min(self.forced, 0xFFFF),
            gap=int(self.gap), brk=int(self.broken), flush=int(self.flush), bank=self.bank)


class ClusterModel:
    """Consumes series starts, candidates and series ends, and produces the records and headers."""

    OPEN = 64
    CARRY = 64

    def __init__(self, links):
        self.links = links
        self.table = [None] * self.OPEN
        self.carry = {}
        self.carry_set = {}
        self.block_set = None
        self.trial = 0
        self.set_end = False
        self.out = []
        self.early = 0
        self.carry_full = 0
        self.forced = 0
        self.merges = 0
        self.folds = 0
        self.candidates = 0
        self.chained = 0
        self.tau_moved = 0
        self.sat_joined = 0
        self.recorded_count = 0
        self.last_slot = None

    # output
    def _close(self, cluster, forced):
        self.tau_moved += cluster.tau is not cluster.best
        self.sat_joined += cluster.saturated and not cluster.best.sat
        self.out.append((False, candidate_record(cluster, self.block_set.beam, forced)))
        self.block_set.closed += 1
        if forced:
            self.block_set.forced += 1

    def _sweep(self, indices, carry_allowed=True):
        block_end = (self.block_set.index + P["MFB_BLOCK"]) & MASK32
        for index in indices:
            cluster = self.table[index]
            self.table[index] = None
            near = near_end(block_end, cluster.time_hi, cluster.level_hi, self.block_set.link)
            if not carry_allowed or not near:
                self._close(cluster, False)
            elif cluster.carried:
                self.forced += 1
                self._close(cluster, True)
            elif cluster.incomplete or len(self.carry.setdefault(self.block_set.beam, [])) >= self.CARRY:
                self.carry_full += 1
                self._close(cluster, True)
            else:
                self.carry[self.block_set.beam].append(cluster.carried_copy())

    def _close_set(self, carry_allowed=True):
        remaining = [index for index, cluster in enumerate(self.table) if cluster is not None]
        self._sweep(remaining, carry_allowed)
        self.out.append((True, self.block_set.header()))
        if not self.block_set.flush:
            self.carry_set[self.block_set.beam] = (self.block_set.index, self.block_set.bank)
        self.block_set = None

    def _open_set(self, block_set):
        self.block_set = block_set
        self.recorded_count = 0
        for slot, cluster in enumerate(self.carry.get(block_set.beam, [])):
            self.table[slot] = cluster
        self.carry[block_set.beam] = []

    # events
    def start(self, beam, trial, index, bank, verdict_gap=False, set_start=False, set_end=False, broken=False):
        if set_start or self.block_set is None:
            if self.block_set is not None:
                self._close_set()
            self._open_set(BlockSet(beam, index, bank, self.links[bank], broken=broken))
        if verdict_gap:
            self.block_set.gap = True
        self.trial = trial
        self.set_end = set_end

    def candidate(self, candidate):
        link = self.block_set.link
        block_end = (self.block_set.index + P["MFB_BLOCK"]) & MASK32
        near = in_reach(block_end, candidate.time, link)
        self.candidates += 1
        joined = Cluster.of(candidate)
        linked = [index for index, cluster in enumerate(self.table) if cluster is not None and cluster.links(candidate, link)]
        if linked:
            self.merges += len(linked) > 1
            self.folds += len(linked) - 1
            self.chained += self.last_slot in linked
            self.last_slot = linked[0]
            target = self.table[linked[0]]
            for index in linked[1:]:
                target.absorb(self.table[index])
                self.table[index] = None
        else:
            if all(cluster is not None for cluster in self.table):
                victim = min(range(self.OPEN), key=lambda index: (self.table[index].last_trial(), index))
                self.early += 1
                self._close(self.table[victim], True)
                self.table[victim] = None
            slot = self.table.index(None)
            self.table[slot] = target = joined
            self.last_slot = slot
            joined = None
        if joined is not None:
            target.absorb(joined)
        if near and not target.carried:
            if candidate.trial in target.worded:
                target.recorded.append((candidate.trial, candidate.time))
            elif self.recorded_count < record_size():
                self.recorded_count += 1
                target.worded.add(candidate.trial)
                target.recorded.append((candidate.trial, candidate.time))
            else:
                target.incomplete = True

    def end(self):
        swept = [
            index for index, cluster in enumerate(self.table) if cluster is not None and cluster.last_trial() < self.trial
        ]
        self._sweep(swept)
        if self.set_end:
            self._close_set()

    def flush(self):
        if self.block_set is not None:
            self._close_set(carry_allowed=False)
        for beam in sorted(self.carry):
            if self.carry[beam]:
                index, bank = self.carry_set[beam]
                self._open_set(BlockSet(beam, index, bank, self.links[bank], flush=True))
                self._close_set(carry_allowed=False)
