"""Shared steps of the design-review tests: record decoding, context records and independent checks."""

import os
import sys

# The top-level environment sits one folder up
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from mfb_bench import CTX_BASE, Bench  # noqa: E402
from mfb_driver import CTRL_ENABLE, CTRL_SWAP, STATUS_BANK, STATUS_IDLE  # noqa: E402
from mfb_model import decode_candidate, decode_header  # noqa: E402
from mfb_model.records import decode_context_norm  # noqa: E402
from mfb_stimulus import Pulse, Traffic  # noqa: E402

MASK32 = (1 << 32) - 1
RECORD_BYTES = 1024
BEAT_BYTES = 16
IRQ_GAP = 1 << 4
IRQ_IDLE = 1 << 5

__all__ = ["ReviewBench", "Pulse", "Traffic", "CTX_BASE", "CTRL_ENABLE", "CTRL_SWAP", "STATUS_BANK", "STATUS_IDLE",
           "IRQ_GAP", "IRQ_IDLE"]


# Inputs that start a transfer into the block
TRANSFER_INPUTS = ("s_axis_tvalid", "m_axi_ctx_rvalid", "m_axi_ctx_bvalid", "m_axi_ring_bvalid", "s_axil_awvalid",
                   "s_axil_wvalid", "s_axil_arvalid")


class ReviewBench(Bench):
    """The shared bench, with no transfer offered during the random start.

    The environment drives random values on every input for a few cycles before each test's reset, while the
    block is still running from the previous test. A random valid there breaks the bus protocol and trips the
    bound checkers, so we hold the valid inputs low and keep the rest random.
    """

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        randomize = self.env.randomize_inputs

        def randomize_without_transfers():
            randomize()
            for name in TRANSFER_INPUTS:
                getattr(dut, name).value = 0

        self.env.randomize_inputs = randomize_without_transfers


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def series_number(build, beam, trial):
    return beam * build.trials + trial


# Lists and records

class RingList:
    """One list read from the ring, decoded."""

    def __init__(self, records):
        self.records = records
        self.header = decode_header(records[0])
        self.candidates = [decode_candidate(record) for record in records[1:]]

    @property
    def beam(self):
        return self.header["beam"]

    @property
    def index(self):
        return self.header["index"]

    @property
    def flush(self):
        return bool(self.header["flush"])

    def __repr__(self):
        header = self.header
        return (f"list(beam {header['beam']}, index {header['index']:#x}, {header['count']} records, "
                f"gap {header['gap']}, break {header['brk']}, flush {header['flush']}, bank {header['bank']})")


def ring_lists(lists):
    return [RingList(records) for records in lists]


def lists_of(lists, beam, index=None, flush=None):
    return [entry for entry in ring_lists(lists)
            if entry.beam == beam and (index is None or entry.index == index)
            and (flush is None or entry.flush == flush)]


def candidates_of(lists, beam=None):
    """Every candidate record with the list that holds it."""
    found = []
    for entry in ring_lists(lists):
        if beam is not None and entry.beam != beam:
            continue
        for candidate in entry.candidates:
            found.append((entry, candidate))
    return found


def integer_time(candidate):
    return candidate["toa_int"] & MASK32


def overlaps_trials(candidate, low, high):
    return candidate["trial_lo"] <= high and candidate["trial_hi"] >= low


def near_time(candidate, centre, reach):
    return abs(signed32(integer_time(candidate) - (centre & MASK32))) <= reach


def describe(candidate):
    return (f"trial {candidate['trial']} ({candidate['trial_lo']}-{candidate['trial_hi']}) level {candidate['level']} "
            f"template {candidate['template']} toa {candidate['toa']:#x} snr {candidate['snr'] / 256:.2f} "
            f"members {candidate['members']} carried {candidate['carried']} forced {candidate['forced']}")


def stamp_position(candidate, header_index, group_delay):
    """16 * offset + fraction of a record, in sixteenths of a level sample, from a header and a group delay.

    Returns None when the ToA cannot come from that header and group delay at the record's level.
    """
    level = candidate["level"]
    group = (group_delay << level) - 8 * ((1 << level) - 1)
    scaled = (candidate["toa"] - (header_index << 4) + group) & ((1 << 68) - 1)
    if scaled >> 67:
        scaled -= 1 << 68
    if scaled % (1 << level):
        return None
    return scaled >> level


# Context records

def record_stats(memory, build, series):
    """(B, S, R) of every level as the block last wrote them back."""
    base = CTX_BASE + RECORD_BYTES * series
    stats = []
    for level in range(build.levels):
        word = memory.read_word(base + BEAT_BYTES * (2 + level))
        fields = decode_context_norm(word)
        stats.append((fields["baseline"], fields["sigma"], fields["recip"]))
    return stats


class WritebackLog:
    """Statistics of chosen series, taken from the context memory at every writeback response."""

    def __init__(self, memory, build, series):
        self.memory = memory
        self.build = build
        self.snapshots = {number: [] for number in series}
        self.addresses = {CTX_BASE + RECORD_BYTES * number: number for number in series}
        memory.after_write.append(self._written)

    def _written(self, address):
        number = self.addresses.get(address)
        if number is not None:
            self.snapshots[number].append(record_stats(self.memory, self.build, number))


def model_stats_after_blocks(model, build, beam, trial):
    """The model's statistics after every block of one series, in block order."""
    entries = [entry for entry in model.trace if entry["beam"] == beam and entry["trial"] == trial]
    after = [entry["stats"] for entry in entries[1:]]
    address = (model.ctx_base + RECORD_BYTES * series_number(build, beam, trial)) & ((1 << 64) - 1)
    after.append(model.contexts[address].stats)
    return [[(stats.baseline, stats.sigma, stats.recip) for stats in levels] for levels in after]


# Model trace

def trace_block(model, beam, trial, index):
    for entry in model.trace:
        if (entry["beam"], entry["trial"], entry["index"]) == (beam, trial, index):
            return entry
    raise AssertionError(f"the model trace has no block of beam {beam} trial {trial} at {index:#x}")


def pending_peak(entry, level, threshold):
    """Whether the block ends on a rising selected value above the threshold at this level."""
    selected = entry["outputs"][level].max(axis=0)
    return bool(selected[-1] > threshold and selected[-2] < selected[-1])


def model_members(model, beam, indices):
    """Candidates of one beam from blocks with the given header indices, as the model confirmed them."""
    members = []
    for entry in model.trace:
        if entry["beam"] == beam and entry["index"] in indices and entry["peaks"]:
            members += [member for _, member in entry["peaks"]]
    return members


def clip_fallback_levels(samples, loaded, clip_k, levels):
    """Levels at which more than half of the strided samples fall outside the clip limits."""
    found = []
    for level in range(levels):
        scale = 1 << level
        sums = [sum(int(value) for value in samples[start:start + scale]) for start in range(0, len(samples), scale)]
        count = len(sums)
        strided = [sums[position * count // 32] << 4 for position in range(32)]
        baseline, sigma = loaded[level].baseline, loaded[level].sigma
        above = sum(1 for value in strided if value > baseline + clip_k * sigma)
        below = sum(1 for value in strided if value < baseline - clip_k * sigma)
        if above > 16 or below > 16:
            found.append(level)
    return found


# Friends-of-friends

def friends_of_friends(members, link):
    """Groups of members joined by chains of pairs within one trial, one level and the link time."""
    parent = list(range(len(members)))

    def root(item):
        while parent[item] != item:
            parent[item] = parent[parent[item]]
            item = parent[item]
        return item

    for first in range(len(members)):
        for second in range(first + 1, len(members)):
            a, b = members[first], members[second]
            if abs(a.trial - b.trial) <= 1 and abs(a.level - b.level) <= 1 \
                    and abs(signed32(a.time - b.time)) <= link:
                parent[root(first)] = root(second)

    groups = {}
    for item in range(len(members)):
        groups.setdefault(root(item), []).append(members[item])
    return list(groups.values())


def group_signature(group):
    best = min(group, key=lambda member: member.key)
    return (len(group), min(member.trial for member in group), max(member.trial for member in group),
            best.toa, best.trial, best.level)


def record_signature(candidate):
    return (candidate["members"], candidate["trial_lo"], candidate["trial_hi"], candidate["toa"],
            candidate["trial"], candidate["level"])


# Control

async def disable_until_idle(bench, limit=400000, poll=64):
    """Clear enable and poll until idle, returning the ring head read right after idle was seen."""
    driver = bench.driver
    await driver.write("CTRL", 0)
    for _ in range(0, limit, poll):
        await bench.env.wait_cycles(poll)
        status = await driver.read_value("STATUS")
        if status & STATUS_IDLE:
            return await driver.read_value("RING_HEAD")
    raise AssertionError(f"STATUS.idle did not rise within {limit} cycles of clearing enable")
