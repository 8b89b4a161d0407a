"""Transaction-level model of the front end: input beats and register writes in, block sets and counters out.

Events whose outcome depends on timing at the ports (an input overflow, a failed write or read, the ring overtaken,
the block being sent when enable falls) are inputs of the model. A test reports each one where it sees it, and the
model works out what follows from it, so the output can be compared sample for sample."""

from dataclasses import dataclass, field

import numpy as np

from .build import FdmtBuild
from .fdmt import stage1, stage2
from .paths import operand_misses
from .plan import TABLE_INIT, TABLE_OFFSET, TABLE_ROW, Plan
from .registers import (ADDRESS, COUNTER_MAX, COUNTERS, CTRL_CLEAR, CTRL_ENABLE, CTRL_SWAP, IRQ_PLAN, IRQ_RERR,
                        IRQ_WERR, MASK_WINDOW, NAME, OKAY, PLAN_ROWS, RESET, SLVERR, STATUS_BANK, STATUS_ENABLED,
                        STATUS_IDLE, STATUS_PLAN, STATUS_RERR, STATUS_SWAP, STATUS_WERR, WRITABLE, build_values)
from .stream import HEADER, RESTART, unpack_channels

# Capacities of the builds: most rows per beam at every level, over the supported band
ROWS_CAP = {"small": (80, 48, 32, 24), "large": (2050, 1538, 1282, 1154, 1090)}

CUT_OVERTAKE = "overtake"
CUT_READ_ERROR = "read error"
CUT_DISABLE = "disable"
CUT_COUNTER = {CUT_OVERTAKE: "CNT_DROP_OVERTAKE", CUT_READ_ERROR: "CNT_DROP_ERROR", CUT_DISABLE: "CNT_DROP_DISABLE"}


@dataclass
class BlockSet:
    beam: int
    block: int
    index: int
    first: bool
    samples: np.ndarray  # active trials x T
    saturations: list  # per trial
    sent_trials: int = None  # trials sent when the set was cut, None when whole
    cause: str = None

    @property
    def trials(self):
        return self.samples.shape[0] if self.sent_trials is None else self.sent_trials


@dataclass
class Segment:
    """A beam's run of consecutive admitted indices since its last restart."""
    start: int
    newest: int = None
    spectra: dict = field(default_factory=dict)
    first_block: int = 0


@dataclass
class Beam:
    segment: Segment = None
    previous: int = None
    lost: bool = False


class FdmtModel:
    """Feed beats with beat() or spectra with spectrum(), registers with write(); expected output is in sets
    (sent order within a beam), the counters in counters."""

    def __init__(self, build):
        self.build = build if isinstance(build, FdmtBuild) else FdmtBuild.named(build)
        self.fixed = build_values(self.build)
        self.reset()

    # reset and registers
    def reset(self):
        build = self.build
        self.registers = dict(RESET)
        self.registers["ACTIVE"] = self.fixed["ACTIVE"]
        self.registers["PLAN_ROWS"] = [0] * (build.levels + 1)
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.status = 0
        self.enabled = False
        self.tables = {table: [0] * self.table_size(table) for table in self.table_numbers()}
        self.masks = [[0] * build.channels, [0] * build.channels]
        self.bank = 0
        self.swap_at = None
        self.newest_any = None
        self.beams = [Beam() for _ in range(build.beams)]
        self.sets = []
        self.drops = []
        self.failed = {beam: [] for beam in range(build.beams)}
        self.swap_blocks = set()
        self.plan = None
        self.open = None
        self.stray = False
        self.spectrum_misses = 0

    def table_numbers(self):
        return [TABLE_INIT] + list(range(1, self.build.levels + 1)) + [TABLE_ROW, TABLE_OFFSET]

    def table_size(self, table):
        build = self.build
        if table == TABLE_INIT:
            return build.channels
        if table in (TABLE_ROW, TABLE_OFFSET):
            return build.subbands
        return build.channels >> table

    @property
    def active_beams(self):
        return self.registers["ACTIVE"] & 0xF

    @property
    def active_trials(self):
        return self.registers["ACTIVE"] >> 16 & 0x7FF

    def count(self, name, amount=1):
        self.counters[name] = min(COUNTER_MAX, self.counters[name] + amount)

    def write(self, address, data):
        """Register write. Returns the response (OKAY or SLVERR)."""
        build = self.build
        if MASK_WINDOW <= address < MASK_WINDOW + build.channels // 8:
            if self.swap_at is not None:
                return SLVERR
            word = (address - MASK_WINDOW) >> 2
            for bit in range(32):
                self.masks[1 - self.bank][32 * word + bit] = data >> bit & 1
            return OKAY
        if PLAN_ROWS <= address <= PLAN_ROWS + 4 * build.levels:
            if self.enabled:
                return SLVERR
            self.registers["PLAN_ROWS"][(address - PLAN_ROWS) >> 2] = data & 0xFFFF
            return OKAY
        name = NAME.get(address)
        if name not in WRITABLE:
            return OKAY
        mask, condition = WRITABLE[name]
        if condition == "idle" and self.enabled:
            return SLVERR
        if name == "CTRL":
            return self.control(data)
        if name == "PLAN_DATA":
            table = self.registers["PLAN_INDEX"] >> 16 & 0xF
            entry = self.registers["PLAN_INDEX"] & 0xFFFF
            if table in self.tables and entry < len(self.tables[table]):
                self.tables[table][entry] = data & mask
            self.registers["PLAN_INDEX"] = (self.registers["PLAN_INDEX"] & 0xF0000) | (entry + 1) & 0xFFFF
            return OKAY
        if name == "IRQ_STATUS":
            self.registers["IRQ_STATUS"] &= ~data & mask
            return OKAY
        self.registers[name] = data & mask
        return OKAY

    def control(self, data):
        if data & CTRL_CLEAR:
            self.counters = dict.fromkeys(COUNTERS, 0)
        if data & CTRL_SWAP:
            self.request_swap()
        if data & CTRL_ENABLE and not self.enabled:
            if not self.plan_fits():
                self.status |= STATUS_PLAN
                self.raise_irq(IRQ_PLAN)
                return SLVERR
            self.start()
        elif not data & CTRL_ENABLE and self.enabled:
            self.stop()
        return OKAY

    def raise_irq(self, bit):
        self.registers["IRQ_STATUS"] |= bit

    def plan_fits(self):
        caps = ROWS_CAP[self.build.name]
        totals = self.registers["PLAN_ROWS"]
        window = self.registers["PLAN_WINDOW"]
        if any(total == 0 or total > cap for total, cap in zip(totals, caps)):
            return False
        return 0 < window <= self.build.cache_beats

    def read(self, address):
        """Register value, for registers whose value does not depend on timing."""
        if address in (ADDRESS[name] for name in ("ID", "SIZE0", "SIZE1", "SIZE2")):
            return self.fixed[NAME[address]]
        if MASK_WINDOW <= address < MASK_WINDOW + self.build.channels // 8:
            word = (address - MASK_WINDOW) >> 2
            return sum(self.masks[1 - self.bank][32 * word + bit] << bit for bit in range(32))
        if PLAN_ROWS <= address <= PLAN_ROWS + 4 * self.build.levels:
            return self.registers["PLAN_ROWS"][(address - PLAN_ROWS) >> 2]
        name = NAME.get(address)
        if name in COUNTERS:
            return self.counters[name]
        if name == "STATUS":
            return self.status_word()
        if name == "CTRL":
            return CTRL_ENABLE if self.enabled else 0
        if name == "PLAN_DATA":
            return 0
        return self.registers.get(name, 0)

    def status_word(self, idle=None):
        word = self.status
        if idle if idle is not None else not self.enabled:
            word |= STATUS_IDLE
        if self.bank:
            word |= STATUS_BANK
        if self.swap_at is not None:
            word |= STATUS_SWAP
        if self.enabled:
            word |= STATUS_ENABLED
        return word

    # enable and disable
    def start(self):
        self.plan = self.loaded_plan()
        self.spectrum_misses = operand_misses(self.plan)
        self.enabled = True
        self.status &= ~STATUS_PLAN
        self.newest_any = None
        for beam in self.beams:
            beam.segment = None
            beam.previous = None
            beam.lost = False

    def stop(self):
        self.enabled = False
        self.close_spectrum()
        for number in range(self.build.beams):
            self.end_segment(number, None)

    def loaded_plan(self):
        build = self.build
        return Plan.from_entries(build.channels, build.trials, build.levels, build.block, self.tables,
                                 self.registers["PLAN_WINDOW"])

    def load_plan(self, plan):
        """Register writes that load a plan, as software does: (address, data) pairs."""
        writes = []
        for table, words in plan.entries().items():
            writes.append((ADDRESS["PLAN_INDEX"], table << 16))
            writes += [(ADDRESS["PLAN_DATA"], word) for word in words]
        writes += [(PLAN_ROWS + 4 * m, total) for m, total in enumerate(plan.totals)]
        writes.append((ADDRESS["PLAN_WINDOW"], plan.window))
        return writes

    # mask swap
    def request_swap(self):
        if self.swap_at is not None:
            return
        if not self.enabled:
            self.bank ^= 1
            return
        block = self.build.block
        self.swap_at = 0 if self.newest_any is None else (self.newest_any // block + 1) * block
        for beam in range(self.active_beams):
            if self.swap_at >= block:
                self.swap_blocks.add((beam, self.swap_at // block - 1))

    # input beats
    def beat(self, tdata, tuser, tlast):
        if tuser & HEADER:
            self.close_spectrum()
            self.header(tdata, tuser >> 1 & 0x7, bool(tuser & RESTART))
            return
        if self.open is None:
            if not self.stray:
                self.stray = True
                if self.enabled:
                    self.count("CNT_LONG")
            return
        if self.open["discard"]:
            return
        if len(self.open["values"]) == self.build.data_beats:
            if not self.open["long"]:
                self.open["long"] = True
                self.count("CNT_LONG")
            return
        self.open["values"].append(tdata)
        if tlast or len(self.open["values"]) == self.build.data_beats:
            self.finish_spectrum()

    def header(self, index, beam, restart, overflow=False):
        self.stray = False
        if not self.enabled:
            self.count("CNT_DISCARD")
            self.open = {"discard": True}
            return
        if beam >= self.active_beams:
            self.count("CNT_RANGE")
            self.open = {"discard": True}
            return
        if overflow:
            self.count("CNT_OVERFLOW")
            self.beams[beam].lost = True
            self.open = {"discard": True}
            return
        self.open = {"discard": False, "beam": beam, "index": index, "restart": restart, "values": [],
                     "long": False, "done": False}

    def finish_spectrum(self):
        spectrum = self.open
        spectrum["done"] = True
        if len(spectrum["values"]) < self.build.data_beats:
            self.count("CNT_SHORT")
        self.admit(spectrum)
        self.open = {"discard": False, "long": False, "done": True, "values": [0] * self.build.data_beats}

    def close_spectrum(self):
        """A header or disable ends the open spectrum, completing a short one."""
        if self.open is not None and not self.open["discard"] and not self.open["done"]:
            self.finish_spectrum()
        self.open = None

    def overflow(self, beam, index):
        """A header that found no room in the input FIFO: the spectrum is dropped whole."""
        self.close_spectrum()
        self.header(index, beam, False, overflow=True)

    def spectrum(self, beam, index, values, restart=False):
        """A whole spectrum as one transaction."""
        self.close_spectrum()
        self.header(index, beam, restart)
        if self.open is not None and not self.open["discard"]:
            words = np.asarray(values, dtype=np.uint8).reshape(-1, 8).view("<u8").ravel()
            self.open["values"] = [int(word) for word in words]
            self.finish_spectrum()
        self.open = None

    # admitted spectra
    def admit(self, spectrum):
        build = self.build
        beam_number = spectrum["beam"]
        index = spectrum["index"]
        beam = self.beams[beam_number]
        self.count("CNT_SPECTRA")
        self.count("CNT_PLAN_ERR", self.spectrum_misses)

        # mask bank, switched by the first spectrum at or past the swap point
        if self.swap_at is not None and index >= self.swap_at:
            self.bank ^= 1
            self.swap_at = None
        fill = self.registers["FILL"] & 0xFF
        values = []
        for word in spectrum["values"]:
            values += unpack_channels(word)
        values += [fill] * (build.channels - len(values))
        mask = self.masks[self.bank]
        values = np.array([fill if mask[c] else values[c] for c in range(build.channels)], dtype=np.int64)

        # continuity
        gap = beam.previous is not None and index != beam.previous + 1
        if beam.segment is None or spectrum["restart"] or gap or beam.lost:
            if gap:
                self.count("CNT_GAP")
            self.count("CNT_RESTART")
            self.end_segment(beam_number, index)
            first_block = -(-index // build.block)
            beam.segment = Segment(start=index, first_block=first_block)
        beam.previous = index
        beam.lost = False
        self.newest_any = index if self.newest_any is None else max(self.newest_any, index)

        segment = beam.segment
        segment.spectra[index] = values
        segment.newest = index
        span = build.block + self.active_trials - 1
        if (index - span + 1) % build.block == 0:
            block = (index - span + 1) // build.block
            if block >= segment.first_block:
                self.block_ready(beam_number, block)

    def end_segment(self, beam_number, restart_at):
        """Block sets of the beam's segment that had begun and not completed are dropped at a restart."""
        segment = self.beams[beam_number].segment
        if segment is None or segment.newest is None:
            return
        if restart_at is not None:
            span = self.build.block + self.active_trials - 1
            block = max(segment.first_block, 0)
            while block * self.build.block <= segment.newest:
                if block * self.build.block + span - 1 > segment.newest:
                    self.count("CNT_DROP_RESTART")
                    self.drops.append((beam_number, block, "restart"))
                block += 1
        self.beams[beam_number].segment = None

    def block_ready(self, beam_number, block):
        build = self.build
        segment = self.beams[beam_number].segment
        start = block * build.block
        span = build.block + self.active_trials - 1
        if (beam_number, block) in self.swap_blocks:
            self.swap_blocks.discard((beam_number, block))
            self.count("CNT_DROP_SWAP")
            self.drops.append((beam_number, block, "swap"))
            return
        if any(first <= start + span - 1 and last >= start for first, last in self.failed[beam_number]):
            self.count("CNT_DROP_ERROR")
            self.drops.append((beam_number, block, "write error"))
            return
        spectra = np.stack([segment.spectra[start + i] for i in range(span)], axis=1)
        rows, _ = stage1(self.plan, spectra)
        offset = self.registers["OUT_OFFSET"]
        offset = offset - (1 << 32) if offset & 1 << 31 else offset
        samples, _, _, errors = stage2(self.plan, rows, self.active_trials, build.cache_beats, offset,
                                       self.registers["OUT_SHIFT"])
        saturations = [int(np.count_nonzero((samples[d] == -32768) | (samples[d] == 32767)))
                       for d in range(self.active_trials)]
        self.count("CNT_PLAN_ERR", errors)
        first = block == segment.first_block
        self.sets.append(BlockSet(beam_number, block, start, first, samples.astype(np.int64), saturations))
        self.count("CNT_SETS")
        self.count("CNT_SATURATE", sum(saturations))

        # spectra no later block needs
        for index in [index for index in segment.spectra if index < start + build.block]:
            del segment.spectra[index]

    # events seen at the ports
    def write_error(self, beam, first, last):
        """A write of the beam's spectra first..last (one tile) had an error response."""
        self.count("CNT_AXI_WERR")
        self.status |= STATUS_WERR
        self.raise_irq(IRQ_WERR)
        self.failed[beam].append((first, last))

    def cut(self, beam, block, sent_trials, cause):
        """The block set was cut after sent_trials trials (ring overtaken, read error or disable)."""
        for number in range(len(self.sets) - 1, -1, -1):
            item = self.sets[number]
            if item.beam == beam and item.block == block:
                break
        else:
            raise KeyError(f"no block set {block} of beam {beam}")
        if sent_trials >= item.samples.shape[0]:
            return
        item.sent_trials = sent_trials
        item.cause = cause
        self.count(CUT_COUNTER[cause])
        self.count("CNT_SATURATE", -sum(item.saturations[sent_trials:]))
        if cause == CUT_READ_ERROR:
            self.count("CNT_AXI_RERR")
            self.status |= STATUS_RERR
            self.raise_irq(IRQ_RERR)

    def read_error_only(self):
        """A read error response that cut no block set (its set was already cut)."""
        self.count("CNT_AXI_RERR")
        self.status |= STATUS_RERR
        self.raise_irq(IRQ_RERR)

    def unsent(self, beam, block, cause):
        """A set the model expected that never started: the ring was overtaken before its first fetch, or enable
        fell before it started. Only the overtaken set is counted as dropped."""
        for number, item in enumerate(self.sets):
            if item.beam == beam and item.block == block:
                del self.sets[number]
                self.counters["CNT_SETS"] -= 1
                self.count("CNT_SATURATE", -sum(item.saturations))
                if cause == CUT_OVERTAKE:
                    self.count("CNT_DROP_OVERTAKE")
                return item
        raise KeyError(f"no block set {block} of beam {beam}")

    def irq(self):
        return bool(self.registers["IRQ_STATUS"] & self.registers["IRQ_ENABLE"])

    def sets_of(self, beam):
        return [item for item in self.sets if item.beam == beam]
