"""Transaction-level model of the block: beats and register accesses in, lists, triggers and counters out."""

import copy
from dataclasses import dataclass, field

import numpy as np

from . import registers as reg
from .cluster import ClusterTable, Member, signed32, top_k, MASK32
from .coincidence import ArrivingList, CoincidenceStage, popcount
from .datapath import (LevelLookback, Stats, decimate, effective_coefficients, filter_level, find_peaks, tau_class,
                       saturated_windows, scale_level, slot_index, to_signed, toa_of, update_stats)
from .records import (CANDIDATE_FIELDS, HEADER_FIELDS, decode_candidate, decode_header, encode_candidate,
                      encode_header, replace, trigger_beats)

MASK64 = (1 << 64) - 1

SEED = "seed"
GAP = "gap"
CONTINUOUS = "continuous"


@dataclass
class SeriesContext:
    series: int
    epoch: int
    stats: list
    history: list
    lookback: list
    expected: int = 0
    continuous: bool = False
    reseed: bool = False
    after_seed: bool = False
    valid: bool = True

    @classmethod
    def fresh(cls, build, series, epoch):
        return cls(series=series, epoch=epoch,
                   stats=[Stats() for _ in range(build.levels)],
                   history=[np.zeros(build.taps - 1, dtype=np.int64) for _ in range(build.levels)],
                   lookback=[LevelLookback() for _ in range(build.levels)])


@dataclass
class Block:
    beam: int
    trial: int
    index: int
    first: bool
    samples: list = field(default_factory=list)


@dataclass
class BlockSet:
    beam: int
    index: int
    bank: int
    last_trial: int
    brk: bool
    gap: bool = False
    closed: list = field(default_factory=list)


class MfbModel:
    def __init__(self, build, trace=False, ring_capacity=True):
        self.build = build
        self.slots = slot_index(build)
        self.ring_capacity = ring_capacity
        self.contexts = {}
        self.previous = {}
        self.lists = []
        self.written = []
        self.triggers = []
        self.trigger_lists = []
        self.vetoed = []
        self.judged_by = []
        self.closed = []
        self.coin = None
        self.trace = [] if trace else None
        self.reset()

    # Reset

    def reset(self, clear_memory=False):
        """Block reset. Context records in memory survive unless clear_memory is set."""
        build = self.build
        if clear_memory:
            self.contexts = {}
            self.previous = {}
        self.counters = {name: 0 for name in reg.COUNTERS}
        self.thresholds = [{name: value for name, _, _, value in reg.THRESHOLD_FIELDS} for _ in range(2)]
        self.coefficients = [np.zeros((build.templates, build.taps), dtype=np.int64) for _ in range(2)]
        self.group_delays = [[0] * build.templates for _ in range(2)]
        self._folded = [None, None]
        self.enabled = False
        self.idle = True
        self.bank = 0
        self.swap_pending = False
        self.swap_open_set = None
        self.swap_lists = set()
        self._lose_waiting_lists()
        self.lists_out = set(range(len(self.lists)))
        self.epoch = 0
        self.active_beams = build.beams
        self.active_trials = build.trials
        self.ctx_base = 0
        self.ring_base = 0
        self.ring_size = 0
        self.ring_head = 0
        self.ring_tail = 0
        self.irq_enable = 0
        self.irq_status = 0
        self.coin_mode = reg.COIN_MODE_OFF
        self.coin_veto = False
        self.coin_time = reg.COIN_TIME_RESET
        self.coin_trial = reg.COIN_TRIAL_RESET
        self.coin_beams = build.coin_beams
        self.coin = CoincidenceStage(build)

        self.block = None
        self.held = None
        self.discarding = False
        self.stray_counted = False
        self.open_set = None
        self.carry = [[] for _ in range(build.beams)]
        self.carry_index = [0] * build.beams
        self.carry_bank = [0] * build.beams
        self.table = ClusterTable(build.open, self._closed_early, build.log_words)

    def _count(self, name, amount=1):
        self.counters[name] = min(self.counters[name] + amount, reg.COUNTER_MAX)

    @property
    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    # Registers

    def _status(self):
        return (int(self.idle) | self.bank << 1 | int(self.swap_pending) << 2 | int(self.enabled) << 3)

    def _named_value(self, name):
        build = self.build
        values = {
            "ID": 0x4D46 << 16 | int(build.large_build) << 8 | 1,
            "SIZE0": build.beams | build.trials << 8 | build.levels << 24,
            "SIZE1": build.block | build.templates << 16 | build.taps << 24,
            "SIZE2": build.K | build.open << 8 | build.tau_states << 16 | build.carry << 24,
            "CTRL": int(self.enabled) | int(self.swap_pending) << 1,
            "STATUS": self._status(),
            "EPOCH": self.epoch,
            "ACTIVE": self.active_beams | self.active_trials << 16,
            "CTX_BASE_LO": self.ctx_base & 0xFFFFFC00,
            "CTX_BASE_HI": self.ctx_base >> 32,
            "RING_BASE_LO": self.ring_base & 0xFFFFFFE0,
            "RING_BASE_HI": self.ring_base >> 32,
            "RING_SIZE": self.ring_size,
            "RING_HEAD": self.ring_head,
            "RING_TAIL": self.ring_tail,
            "IRQ_ENABLE": self.irq_enable,
            "IRQ_STATUS": self.irq_status,
            "COIN_CTRL": self.coin_mode | int(self.coin_veto) << 4,
            "COIN_TIME": self.coin_time,
            "COIN_TRIAL": self.coin_trial,
            "COIN_BEAMS": self.coin_beams,
        }
        return values.get(name)

    def _decode_address(self, addr):
        """('reg', name) | ('thr', bank, name, width) | ('gd', k) | ('coef', k, j) | None."""
        addr &= 0xFFC
        for name, address in reg.ADDRESS.items():
            if address == addr:
                if name[-1] in "01" and name[:-1] in {field[0] for field in reg.THRESHOLD_FIELDS}:
                    width = {field[0]: field[2] for field in reg.THRESHOLD_FIELDS}[name[:-1]]
                    return ("thr", int(name[-1]), name[:-1], width)
                return ("reg", name)
        if reg.GD_BASE <= addr < reg.COEF_BASE:
            template = (addr - reg.GD_BASE) >> 2
            return ("gd", template) if template < self.build.templates else None
        if addr >= reg.COEF_BASE:
            template, tap = divmod((addr - reg.COEF_BASE) >> 2, reg.COEF_ROW)
            if template < self.build.templates and tap < self.build.taps:
                return ("coef", template, tap)
        return None

    def read_reg(self, addr):
        target = self._decode_address(addr)
        if target is None:
            return 0, "SLVERR"
        kind = target[0]
        if kind == "thr":
            return self.thresholds[target[1]][target[2]], "OKAY"
        if kind == "gd":
            return self.group_delays[1 - self.bank][target[1]], "OKAY"
        if kind == "coef":
            return int(self.coefficients[1 - self.bank][target[1], target[2]]), "OKAY"
        name = target[1]
        if name.startswith("CNT_"):
            return self.counters[name], "OKAY"
        return self._named_value(name), "OKAY"

    def write_reg(self, addr, data, strb=0xF):
        target = self._decode_address(addr)
        if target is None:
            return "SLVERR"
        mask = reg.strobe_mask(strb)
        data &= 0xFFFFFFFF

        def merged(old, width=32):
            return ((old & ~mask) | (data & mask)) & ((1 << width) - 1)

        kind = target[0]
        if kind == "thr":
            _, bank, name, width = target
            if self.swap_pending or (bank == self.bank and not self.idle):
                return "SLVERR"
            self.thresholds[bank][name] = merged(self.thresholds[bank][name], width)
            return "OKAY"
        if kind in ("gd", "coef"):
            if self.swap_pending:
                return "SLVERR"
            inactive = 1 - self.bank
            if kind == "gd":
                self.group_delays[inactive][target[1]] = merged(self.group_delays[inactive][target[1]], 9)
            else:
                old = int(self.coefficients[inactive][target[1], target[2]])
                self.coefficients[inactive][target[1], target[2]] = merged(old, 12)
            self._folded[inactive] = None
            return "OKAY"
        return self._write_named(target[1], data & mask, merged)

    def _write_named(self, name, written, merged):
        if name == "CTRL":
            return self._write_ctrl(written, merged(int(self.enabled)) & reg.CTRL_ENABLE)
        if name == "IRQ_ENABLE":
            self.irq_enable = merged(self.irq_enable) & reg.IRQ_MASK
            return "OKAY"
        if name == "IRQ_STATUS":
            self.irq_status &= ~(written & reg.IRQ_MASK)
            return "OKAY"
        if name == "RING_TAIL":
            return self._write_tail(merged(self.ring_tail) & reg.RING_MASK)
        idle_only = {"EPOCH", "ACTIVE", "CTX_BASE_LO", "CTX_BASE_HI", "RING_BASE_LO", "RING_BASE_HI",
                     "RING_SIZE", "COIN_CTRL", "COIN_TIME", "COIN_TRIAL", "COIN_BEAMS"}
        if name not in idle_only or not self.idle:
            return "SLVERR"
        if name == "EPOCH":
            self.epoch = merged(self.epoch) & 0xFFFF
        elif name == "ACTIVE":
            value = merged(self._named_value("ACTIVE"))
            beams, trials = value & 0xF, (value >> 16) & 0x7FF
            if not (1 <= beams <= self.build.beams and 1 <= trials <= self.build.trials):
                return "SLVERR"
            self.active_beams, self.active_trials = beams, trials
        elif name == "CTX_BASE_LO":
            self.ctx_base = (self.ctx_base & ~MASK32) | (merged(self.ctx_base & MASK32) & 0xFFFFFC00)
        elif name == "CTX_BASE_HI":
            self.ctx_base = (self.ctx_base & MASK32) | merged(self.ctx_base >> 32) << 32
        elif name == "RING_BASE_LO":
            self.ring_base = (self.ring_base & ~MASK32) | (merged(self.ring_base & MASK32) & 0xFFFFFFE0)
            self.ring_head = self.ring_tail = 0
        elif name == "RING_BASE_HI":
            self.ring_base = (self.ring_base & MASK32) | merged(self.ring_base >> 32) << 32
            self.ring_head = self.ring_tail = 0
        elif name == "RING_SIZE":
            value = merged(self.ring_size) & reg.RING_MASK
            if value == 1 or value > 1 << 20:
                return "SLVERR"
            self.ring_size = value
            self.ring_head = self.ring_tail = 0
        elif name == "COIN_CTRL":
            value = merged(self._named_value("COIN_CTRL"))
            if value & reg.COIN_MODE_MASK not in (reg.COIN_MODE_OFF, reg.COIN_MODE_FLAG, reg.COIN_MODE_DROP):
                return "SLVERR"
            self.coin_mode = value & reg.COIN_MODE_MASK
            self.coin_veto = bool(value & reg.COIN_VETO)
        elif name == "COIN_TIME":
            self.coin_time = merged(self.coin_time) & reg.COIN_TIME_MASK
        elif name == "COIN_TRIAL":
            self.coin_trial = merged(self.coin_trial) & reg.COIN_TRIAL_MASK
        elif name == "COIN_BEAMS":
            value = merged(self.coin_beams) & reg.COIN_BEAMS_MASK
            if not 1 <= value <= self.build.beams - 1:
                return "SLVERR"
            self.coin_beams = value
        return "OKAY"

    def _write_ctrl(self, written, enable):
        # Enabling again is refused until the drain has reached idle
        if enable and not self.enabled and not self.idle:
            return "SLVERR"
        if written & reg.CTRL_SWAP and not self.swap_pending:
            self.bank ^= 1
            # The open set and every list not yet out still use the old bank, and nothing is in flight while idle
            if self.idle:
                self.lists_out.update(range(self.lists_arrived))
            self.swap_open_set = None if self.idle else self.open_set
            self.swap_lists = {number for number in range(self.lists_arrived) if number not in self.lists_out}
            self._settle_swap()
        if written & reg.CTRL_CLEAR:
            self.counters = {name: 0 for name in reg.COUNTERS}
        if enable and not self.enabled:
            self.idle = False
        self.enabled = bool(enable)
        self.start_held()
        return "OKAY"

    def list_out(self, number):
        """The list with this number has been written to the ring or dropped, as seen at the ring port."""
        self.lists_out.add(number)
        self._settle_swap()

    def _settle_swap(self):
        self.swap_lists -= self.lists_out
        self.swap_pending = self.swap_open_set is not None or bool(self.swap_lists)

    def _ring_fill(self, head, tail):
        same_lap = (head & reg.RING_WRAP) == (tail & reg.RING_WRAP)
        distance = (head & reg.RING_INDEX_MASK) - (tail & reg.RING_INDEX_MASK)
        return distance if same_lap else distance + self.ring_size

    def _write_tail(self, value):
        if self.ring_size == 0 or (value & reg.RING_INDEX_MASK) >= self.ring_size:
            return "SLVERR"
        step = self._ring_fill(value, self.ring_tail)
        if step < 0 or step > self._ring_fill(self.ring_head, self.ring_tail):
            return "SLVERR"
        self.ring_tail = value
        return "OKAY"

    def _advance_head(self, records):
        index = (self.ring_head & reg.RING_INDEX_MASK) + records
        wrap = self.ring_head & reg.RING_WRAP
        if index >= self.ring_size:
            index -= self.ring_size
            wrap ^= reg.RING_WRAP
        self.ring_head = wrap | index

    # Contexts

    def _record_address(self, series):
        return (self.ctx_base + 1024 * series) & MASK64

    def invalidate_context(self, series, error=False):
        """Make the series' record absent (torn, corrupted or unreadable)."""
        context = self.contexts.get(self._record_address(series))
        if context is not None:
            context.valid = False
        if error:
            self._count("CNT_CTX_ERR")
            self.irq_status |= reg.IRQ_ERROR

    def context_write_error(self, series, memory="new"):
        """A write error response on the series' last writeback.

        memory says what the memory holds afterwards: "new" (the record landed), "old" (the previous
        record survived, so the next block is a gap) or "torn" (part of the burst landed, so the record
        is absent).
        """
        address = self._record_address(series)
        self._count("CNT_CTX_ERR")
        self.irq_status |= reg.IRQ_ERROR
        if memory == "old":
            if address in self.previous:
                self.contexts[address] = self.previous[address]
            else:
                self.contexts.pop(address, None)
        elif memory == "torn" and address in self.contexts:
            self.contexts[address].valid = False

    def ring_write_error(self, records=1):
        """Write error responses on ring records. Their lists still count as written."""
        self._count("CNT_RING_ERR", records)
        self.irq_status |= reg.IRQ_ERROR

    # Input stream

    def push_beat(self, tdata, tuser, tlast=False):
        if tuser & 1:
            self._header(tdata & MASK64, tuser)
            return
        self.start_held()
        if self.block is not None:
            for lane in range(4):
                self.block.samples.append(to_signed((tdata >> (16 * lane)) & 0xFFFF, 16))
            if len(self.block.samples) == self.build.block:
                self._finish_block(short=False)
            elif tlast:
                self._finish_block(short=True)
        elif not self.discarding and not self.stray_counted:
            self._count("CNT_LONG")
            self.stray_counted = True

    def _header(self, index, tuser):
        self.start_held()

        # A header that ends a block short waits until its own block starts, and takes the bank and ACTIVE of then
        if self.block is not None:
            self._finish_block(short=True)
            self.held = (index, tuser)
            return
        self._start_block(index, tuser)

    def start_held(self):
        """The held header's block starts, which needs the block enabled. Without a held header nothing happens.

        The ports show the start no later than the next beat taken, where the model starts it anyway, so a bench
        needs to call this only when it knows an earlier clock.
        """
        if self.held is None or not self.enabled:
            return
        index, tuser = self.held
        self.held = None
        self._start_block(index, tuser)

    def _start_block(self, index, tuser):
        self.discarding = False
        self.stray_counted = False

        beam = (tuser >> 1) & 0x7
        trial = (tuser >> 4) & 0x3FF
        first = bool((tuser >> 14) & 1)
        if beam >= self.active_beams or trial >= self.active_trials:
            self._count("CNT_RANGE")
            self.discarding = True
            return

        current = self.open_set
        if current is not None and beam == current.beam and trial > current.last_trial \
                and index == current.index:
            self._count("CNT_MISSING", trial - current.last_trial - 1)
            current.last_trial = trial
        else:
            order_error = current is not None
            if order_error:
                self._count("CNT_ORDER")
                self._count("CNT_MISSING", self.active_trials - 1 - current.last_trial)
                self._close_set()
            if trial > 0:
                if not order_error:
                    self._count("CNT_ORDER")
                self._count("CNT_MISSING", trial)
            self._open_set(beam, index, trial, brk=order_error or trial > 0)
        self.block = Block(beam=beam, trial=trial, index=index, first=first)

    # Block sets

    def _open_set(self, beam, index, trial, brk):
        self.open_set = BlockSet(beam=beam, index=index, bank=self.bank, last_trial=trial, brk=brk)
        self.table.load(self.carry[beam])
        self.carry[beam] = []

    def _closed_early(self, cluster, reason):
        self._count("CNT_EARLY")
        self.open_set.closed.append(cluster)

    def _before_end(self, time, shift):
        """Whether a time lies within LINK plus (taps - 1) << shift raw samples of the open set's block end."""
        current = self.open_set
        block_end = (current.index + self.build.block) & MASK32
        horizon = self.thresholds[current.bank]["LINK"] + ((self.build.taps - 1) << shift)
        return signed32(block_end - time) <= horizon

    def _near_end(self, cluster):
        return self._before_end(cluster.time_hi, min(cluster.level_hi + 1, self.build.levels - 1))

    def _within_reach(self, time):
        # The next block's deepest level reaches this far back
        return self._before_end(time, self.build.levels - 1)

    def _sweep(self, clusters, flush=False):
        build = self.build
        current = self.open_set
        for cluster in clusters:
            if flush or not self._near_end(cluster):
                pass
            elif cluster.carried:
                cluster.forced = True
                self._count("CNT_FORCED")
            elif cluster.incomplete or len(self.carry[current.beam]) >= build.carry:
                cluster.forced = True
                self._count("CNT_CARRY_FULL")
            else:
                cluster.carry()
                self.carry[current.beam].append(cluster)
                self.carry_index[current.beam] = current.index
                self.carry_bank[current.beam] = current.bank
                continue
            current.closed.append(cluster)

    def _close_set(self, flush=False):
        current = self.open_set
        self._sweep(self.table.take(lambda cluster: True), flush)
        self._emit_list(current.beam, current.index, current.closed, current.bank, current.gap,
                        current.brk, False)
        self.open_set = None
        if current is self.swap_open_set:
            self.swap_open_set = None
            self.swap_lists.add(self.lists_arrived - 1)
            self._settle_swap()

    def _emit_list(self, beam, index, closed, bank, gap, brk, flush):
        self.closed.extend(closed)
        kept, discarded = top_k(closed, self.build.K)
        self._count("CNT_DISCARD", discarded)
        forced = sum(1 for cluster in closed if cluster.forced)
        header = encode_header(index, len(kept), beam, len(closed), discarded, forced, gap, brk, flush, bank)
        records = [encode_candidate(cluster) for cluster in kept]
        self.list_arrives([header] + records)

    def list_arrives(self, records):
        """A list as top-K hands it on, header first, which is where the coincidence stage takes it."""
        header, records = records[0], records[1:]
        number = self.lists_arrived
        self.lists_arrived += 1
        fields = decode_header(header)
        trigger = to_signed(self.thresholds[fields["bank"]]["TRIG"], 20)
        snrs = [decode_candidate(record)["snr"] for record in records]

        if self.coin_mode == reg.COIN_MODE_OFF:
            self._write_list([header] + records)
            self.judged_by.append(number)
            for record, snr in zip(records, snrs):
                if snr >= trigger:
                    self._send_trigger(record, number)
            return

        # Triggers leave at the end of the list's own pass, and the list goes to the ring at its judgement
        arriving = ArrivingList(number, fields["beam"], fields["index"], header, records, fields["bank"])
        self.coin.configure(self.active_beams, self.coin_time, self.coin_trial)
        judged = self.coin.arrive(arriving, time_of=lambda record: record & MASK32, trials_of=self._trial_range)
        for record, snr, mask in zip(records, snrs, arriving.pass_masks):
            if snr < trigger:
                continue
            if self.coin_veto and popcount(mask) >= self.coin_beams:
                self._count("CNT_COIN_VETO")
                self.vetoed.append((trigger_beats(record), number))
                continue
            self._send_trigger(record, number)
        for waiting in judged:
            self._write_judged(waiting)

    @staticmethod
    def _trial_range(record):
        values = decode_candidate(record)
        return values["trial_lo"], values["trial_hi"]

    def _send_trigger(self, record, number):
        self.triggers.append(trigger_beats(record))
        self.trigger_lists.append(number)
        self._count("CNT_TRIG")

    def _write_judged(self, waiting):
        flags = [popcount(mask) >= self.coin_beams for mask in waiting.masks]
        records = [replace(CANDIDATE_FIELDS, record, coin_mask=mask, interference=flag)
                   for record, mask, flag in zip(waiting.records, waiting.masks, flags)]
        flagged = sum(flags)
        removed = 0
        if self.coin_mode == reg.COIN_MODE_DROP:
            records = [record for record, flag in zip(records, flags) if not flag]
            removed = flagged
        header = replace(HEADER_FIELDS, waiting.header, count=len(records), partial=waiting.partial, flagged=flagged,
                         removed=removed)
        self._count("CNT_COIN_FLAG", flagged)
        self._count("CNT_COIN_DROP", removed)
        if waiting.partial:
            self._count("CNT_COIN_PARTIAL")
        if len(self.lists) != waiting.number:
            raise AssertionError(f"list {waiting.number} judged as the ring's list {len(self.lists)}")
        self.judged_by.append(waiting.closer)
        self._write_list([header] + records)

    def _write_list(self, records):
        self.lists.append(records)
        count = len(records) - 1
        fits = self.ring_size >= 1 + count
        if fits and self.ring_capacity:
            fits = 1 + count <= self.ring_size - self._ring_fill(self.ring_head, self.ring_tail)
        self.written.append(fits)
        if fits:
            self._count("CNT_LIST")
            self._advance_head(1 + count)
            self.irq_status |= reg.IRQ_LIST
        else:
            self._count("CNT_LIST_DROP")
            self._count("CNT_CAND_DROP", count)
            self.irq_status |= reg.IRQ_LIST_DROP

    def _lose_waiting_lists(self):
        # A reset empties the coincidence stage, so the lists waiting there never reach the ring. Their
        # numbers go to later lists, and their triggers point at no list.
        if self.coin is not None:
            self.coin.lose_waiting()
        self.lists_arrived = len(self.lists)
        self.trigger_lists = [number if number is not None and number < len(self.lists) else None
                              for number in self.trigger_lists]

    # Series-blocks

    def _folded_bank(self, bank):
        if self._folded[bank] is None:
            self._folded[bank] = effective_coefficients(self.coefficients[bank], self.build)
        return self._folded[bank]

    def _finish_block(self, short):
        build = self.build
        block = self.block
        self.block = None
        self.stray_counted = False
        current = self.open_set
        if short:
            self._count("CNT_SHORT")
        self._count("CNT_BLOCK")

        raw = block.samples + [0] * (build.block - len(block.samples))
        padding = [False] * len(block.samples) + [True] * (build.block - len(block.samples))
        values, pads = decimate(raw, padding, build.levels)

        # Verdict
        series = block.beam * build.trials + block.trial
        address = self._record_address(series)
        context = self.contexts.get(address)
        present = (context is not None and context.valid and context.series == series
                   and context.epoch == self.epoch)
        self.previous[address] = copy.deepcopy(context)
        if not present:
            self._count("CNT_CTX_ABSENT")
            context = SeriesContext.fresh(build, series, self.epoch)
        if not present or block.first or context.reseed:
            verdict = SEED
        elif not context.continuous or context.expected != block.index:
            verdict = GAP
            self._count("CNT_GAP")
            self.irq_status |= reg.IRQ_GAP
            current.gap = True
        else:
            verdict = CONTINUOUS
        seed = verdict == SEED
        if verdict != CONTINUOUS:
            context.history = [np.zeros(build.taps - 1, dtype=np.int64) for _ in range(build.levels)]
            context.lookback = [LevelLookback() for _ in range(build.levels)]
        continues = verdict == CONTINUOUS and not context.after_seed

        # Datapath, level by level
        bank = current.bank
        thresholds = self.thresholds[bank]
        coefficients = self._folded_bank(bank)
        group_delays = list(self.group_delays[bank])
        detect = to_signed(thresholds["DET"], 20)
        peaks = []
        trace = dict(beam=block.beam, trial=block.trial, index=block.index, verdict=verdict, short=short,
                     bank=bank, stats=[], normalized=[], outputs=[], peaks=None)
        for level in range(build.levels):
            stats = context.stats[level]
            normalized = scale_level(values[level], pads[level], stats, seed)
            context.stats[level] = update_stats(values[level], stats, seed, short, thresholds["CLIPK"],
                                                thresholds["SHIFT"], thresholds["FLOOR"])
            saturated = saturated_windows(normalized, context.history[level])
            outputs, context.history[level] = filter_level(normalized, context.history[level], coefficients)
            found, context.lookback[level] = find_peaks(build, level, outputs, context.lookback[level],
                                                        continues, seed, detect, group_delays, self.slots,
                                                        saturated)
            peaks.extend(found)
            if self.trace is not None:
                trace["stats"].append(stats)
                trace["normalized"].append(normalized)
                trace["outputs"].append(outputs)
        peaks.sort(key=lambda peak: peak.slot)

        # Candidates in slot order
        members = []
        link = thresholds["LINK"]
        for peak in peaks:
            member = Member(beam=block.beam, trial=block.trial, level=peak.level, template=peak.template,
                            snr=peak.snr, toa=toa_of(block.index, peak.level, peak.offset, peak.frac, peak.gd),
                            tau_state=peak.tau_state, tau8=peak.tau8, gap=verdict == GAP,
                            tau_class=tau_class(build, peak.level, peak.tau_state), saturated=peak.saturated)
            members.append((peak, member))
            self._count("CNT_CAND")
            self.table.insert(member, link, self._within_reach(member.time))
        if self.trace is not None:
            trace["peaks"] = members
            self.trace.append(trace)

        # End event of the trial
        self._sweep(self.table.take(lambda cluster: cluster.last_trial < block.trial))

        context.expected = (block.index + build.block) & MASK64
        context.continuous = not short
        context.reseed = short and seed
        context.after_seed = seed
        context.epoch = self.epoch
        context.valid = True
        self.contexts[address] = context

        if block.trial == self.active_trials - 1:
            self._close_set()

    # End of traffic

    def flush(self):
        """What the block does once it has been disabled and has drained. A header held while disabled stays held."""
        self.start_held()
        if self.block is not None:
            self._finish_block(short=True)

        # Drain point of the coincidence stage, once every list of the sets in flight has ended its pass
        if self.coin_mode != reg.COIN_MODE_OFF:
            for waiting in self.coin.drain():
                self._write_judged(waiting)

        # A range discard ends only at the next header
        if self.open_set is not None:
            self._close_set(flush=True)
        for beam in range(self.build.beams):
            if self.carry[beam]:
                closed, self.carry[beam] = self.carry[beam], []
                self._emit_list(beam, self.carry_index[beam], closed, self.carry_bank[beam], False, False, True)
        # Every list is out once the block has drained
        self.lists_out.update(range(self.lists_arrived))
        self.swap_open_set = None
        self._settle_swap()
        if not self.enabled:
            self.idle = True
            self.irq_status |= reg.IRQ_IDLE
            self.coin.clear()
        else:
            self.coin.draining = False

    # Convenience

    def candidates(self):
        """Every candidate record of every list, in list order."""
        return [record for records in self.lists for record in records[1:]]
