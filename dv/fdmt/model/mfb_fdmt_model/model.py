"""Transaction-level model of the front end: input beats and register writes in, block sets and counters out.

Events whose outcome depends on timing at the ports (an input overflow, a failed write or read, the ring overtaken,
the block being sent when enable falls, the sets begun when a restart comes) are inputs of the model. A test reports
each one where it sees it, and the model works out what follows from it, so the output can be compared sample for
sample."""

from dataclasses import dataclass, field

import numpy as np

from .build import FdmtBuild
from .fdmt import stage1, stage2
from .plan import TABLE_INIT, TABLE_OFFSET, TABLE_ROW, Plan
from .registers import (ADDRESS, COUNTER_MAX, COUNTERS, CTRL_CLEAR, CTRL_ENABLE, CTRL_SWAP, IDLE_ONLY, IRQ_DROP,
                        IRQ_IDLE, IRQ_OVERFLOW, IRQ_PLAN, IRQ_RERR, IRQ_WERR, MASK_WINDOW, MASKS, NAME, OKAY,
                        PLAN_ROWS, READ_ONLY, RESET, SLVERR, STATUS_BANK, STATUS_ENABLED, STATUS_IDLE, STATUS_PLAN,
                        STATUS_RERR, STATUS_SWAP, STATUS_WERR, build_values, merge_strobes)
from .stream import HEADER, RESTART, unpack_channels

# Row capacity of every level
ROWS_CAP = {"small": (80, 48, 32, 32), "large": (2064, 1552, 1296, 1168, 1104)}
Q16_MAX = 1 << 16

CUT_OVERTAKE = "overtake"
CUT_READ_ERROR = "read error"
CUT_DISABLE = "disable"
CUT_RESTART = "restart"
CUT_COUNTER = {CUT_OVERTAKE: "CNT_DROP_OVERTAKE", CUT_READ_ERROR: "CNT_DROP_ERROR", CUT_DISABLE: "CNT_DROP_DISABLE",
               CUT_RESTART: "CNT_DROP_RESTART"}


@dataclass
class BlockSet:
    beam: int
    block: int
    index: int
    first: bool
    samples: np.ndarray  # active trials x T
    saturations: list  # per trial
    errors: list  # output samples with a term read as zero, per trial
    sent_trials: int = None  # trials sent when the set was cut, None when whole
    cause: str = None

    @property
    def trials(self):
        return self.samples.shape[0] if self.sent_trials is None else self.sent_trials


@dataclass
class Segment:
    """A beam's run of admitted indices since its last restart."""
    start: int
    first_block: int
    newest: int = None
    spectra: dict = field(default_factory=dict)
    complete: list = field(default_factory=list)  # blocks whose span is in, waiting for their tile to close


@dataclass
class Beam:
    segment: Segment = None
    previous: int = None
    lost: bool = False
    lost_range: tuple = None
    begun: int = None  # the beam's block sets begun at the output when its next restart comes, if a test said
    undrained: bool = False


class FdmtModel:
    """Feed beats with beat() or spectra with spectrum(), registers with write(). The block sets that become
    ready are in sets, in the order they become ready, and the counters in counters."""

    def __init__(self, build):
        self.build = build if isinstance(build, FdmtBuild) else FdmtBuild.named(build)
        self.fixed = build_values(self.build)
        self.tables = {table: [0] * self.table_size(table) for table in self.table_numbers()}
        self.reset()

    # reset and registers
    def reset(self):
        """Reset of the block. The plan tables are RAM and keep their contents."""
        build = self.build
        self.registers = dict(RESET)
        self.registers["ACTIVE"] = self.fixed["ACTIVE"]
        self.plan_rows = [0] * (build.levels + 1)
        self.counters = dict.fromkeys(COUNTERS, 0)
        self.sticky = 0
        self.enabled = False
        self.idle = True
        self.masks = [[0] * build.channels, [0] * build.channels]
        self.bank = 0
        self.swap_at = None
        self.newest_any = None
        self.beams = [Beam() for _ in range(build.beams)]
        self.sets = []
        self.drops = []
        self.swap_blocks = set()
        self.plan = None
        self.open = None
        self.stray = False
        self.admitted_since_enable = 0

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
        self.counters[name] = max(0, min(COUNTER_MAX, self.counters[name] + amount))

    def raise_irq(self, bit):
        self.registers["IRQ_STATUS"] |= bit

    def mask_words(self):
        return self.build.channels // 32

    def write(self, address, data, strobe=0xF):
        """Register write. Returns the response (OKAY or SLVERR)."""
        address &= 0xFFC
        build = self.build
        if MASK_WINDOW <= address < MASK_WINDOW + 4 * self.mask_words():
            if self.swap_at is not None:
                return SLVERR
            word = (address - MASK_WINDOW) >> 2
            value = merge_strobes(self.read(address), data, strobe)
            for bit in range(32):
                self.masks[1 - self.bank][32 * word + bit] = value >> bit & 1
            return OKAY
        if PLAN_ROWS <= address <= PLAN_ROWS + 4 * build.levels:
            if not self.idle:
                return SLVERR
            level = (address - PLAN_ROWS) >> 2
            self.plan_rows[level] = merge_strobes(self.plan_rows[level], data, strobe) & 0xFFFF
            return OKAY
        name = NAME.get(address)
        if name is None or name in READ_ONLY:
            return SLVERR
        if name in IDLE_ONLY and not self.idle:
            return SLVERR
        if name == "CTRL":
            return self.control(merge_strobes(self.read(address) & ~(CTRL_SWAP | CTRL_CLEAR), data, strobe))
        if name == "PLAN_DATA":
            return self.plan_data(merge_strobes(0, data, strobe))
        value = merge_strobes(self.registers[name], data, strobe)
        if name == "IRQ_STATUS":
            self.registers[name] &= ~value & MASKS[name]
            return OKAY
        if name == "ACTIVE":
            beams, trials = value & 0xF, value >> 16 & 0x7FF
            if not (1 <= beams <= build.beams and 1 <= trials <= build.trials):
                return SLVERR
        self.registers[name] = value & MASKS[name]
        return OKAY

    def plan_data(self, data):
        table = self.registers["PLAN_INDEX"] >> 16 & 0xF
        entry = self.registers["PLAN_INDEX"] & 0xFFFF
        if table not in self.tables or entry >= len(self.tables[table]):
            return SLVERR
        if table == TABLE_INIT:
            value = data & 0x7
            valid = 1 <= value <= self.build.init_max
        elif table in (TABLE_ROW, TABLE_OFFSET):
            value = data & 0x1FFFF
            valid = value <= Q16_MAX
        else:
            value = data & 0xFFFFFFF
            rows = value >> 17
            valid = (value & 0x1FFFF) <= Q16_MAX and 1 <= rows <= 258 - (1 << table)
        if not valid:
            return SLVERR
        self.tables[table][entry] = value
        self.registers["PLAN_INDEX"] = (self.registers["PLAN_INDEX"] & 0xF0000) | (entry + 1) & 0xFFFF
        return OKAY

    def control(self, data):
        if data & CTRL_ENABLE and not self.enabled:
            if not self.idle:
                return SLVERR
            if not self.plan_fits():
                self.sticky |= STATUS_PLAN
                self.raise_irq(IRQ_PLAN)
                return SLVERR
            self.start()
        elif not data & CTRL_ENABLE and self.enabled:
            self.stop()
        if data & CTRL_CLEAR:
            self.counters = dict.fromkeys(COUNTERS, 0)
        if data & CTRL_SWAP:
            self.request_swap()
        return OKAY

    def plan_fits(self):
        caps = ROWS_CAP[self.build.name]
        if any(total == 0 or total > cap for total, cap in zip(self.plan_rows, caps)):
            return False
        return 0 < self.registers["PLAN_WINDOW"] <= self.build.cache_beats

    def read(self, address):
        """Register value, for registers whose value does not depend on timing."""
        address &= 0xFFC
        if MASK_WINDOW <= address < MASK_WINDOW + 4 * self.mask_words():
            word = (address - MASK_WINDOW) >> 2
            return sum(self.masks[1 - self.bank][32 * word + bit] << bit for bit in range(32))
        if PLAN_ROWS <= address <= PLAN_ROWS + 4 * self.build.levels:
            return self.plan_rows[(address - PLAN_ROWS) >> 2]
        name = NAME.get(address)
        if name in self.fixed and name != "ACTIVE":
            return self.fixed[name]
        if name in COUNTERS:
            return self.counters[name]
        if name == "STATUS":
            return self.status_word()
        if name == "CTRL":
            return (CTRL_ENABLE if self.enabled else 0) | (CTRL_SWAP if self.swap_at is not None else 0)
        if name in self.registers:
            return self.registers[name]
        return 0

    def status_word(self):
        word = self.sticky
        if self.idle:
            word |= STATUS_IDLE
        if self.bank:
            word |= STATUS_BANK
        if self.swap_at is not None:
            word |= STATUS_SWAP
        if self.enabled:
            word |= STATUS_ENABLED
        return word

    def irq(self):
        return bool(self.registers["IRQ_STATUS"] & self.registers["IRQ_ENABLE"])

    # enable, disable and idle
    def start(self):
        self.plan = self.loaded_plan()
        self.enabled = True
        self.idle = False
        self.sticky = 0
        self.newest_any = None
        self.admitted_since_enable = 0
        self.swap_blocks = set()
        for beam in self.beams:
            beam.segment = None
            beam.previous = None
            beam.lost = False
            beam.lost_range = None
            beam.begun = None
            beam.undrained = False

    def stop(self):
        """Enable falls: the spectrum in progress ends short, open block sets are forgotten uncounted."""
        self.close_spectrum()
        self.enabled = False
        for beam in self.beams:
            beam.segment = None

    def idle_reached(self):
        """STATUS.idle rose after a disable, which a test sees at the port."""
        self.idle = True
        self.raise_irq(IRQ_IDLE)
        if self.swap_at is not None:
            self.bank ^= 1
            self.swap_at = None

    def loaded_plan(self):
        build = self.build
        plan = Plan.from_entries(build.channels, build.trials, build.levels, build.block, self.tables,
                                 self.registers["PLAN_WINDOW"])
        return plan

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
        if not self.enabled or self.admitted_since_enable == 0:
            self.bank ^= 1
            return
        block = self.build.block
        self.swap_at = (self.newest_any // block + 1) * block
        for beam in range(self.build.beams):
            self.swap_blocks.add((beam, self.swap_at // block - 1))

    # input beats
    def beat(self, tdata, tuser, tlast):
        if tuser & HEADER:
            self.close_spectrum()
            self.header(tdata, tuser >> 1 & 0x7, bool(tuser & RESTART))
            return
        if self.open is None:
            if not self.stray and self.enabled:
                self.count("CNT_LONG")
            self.stray = True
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
            ended_early = len(self.open["values"]) < self.build.data_beats
            self.finish_spectrum()
            if ended_early:
                self.open = None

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
            self.raise_irq(IRQ_OVERFLOW)
            self.beams[beam].lost = True
            self.open = {"discard": True}
            return
        self.count("CNT_SPECTRA")

        # A spectrum counts as admitted at its header, so a short one still waiting for the header that ends it
        # already sets the newest index and takes its mask bank
        self.admitted_since_enable += 1
        self.newest_any = index if self.newest_any is None else max(self.newest_any, index)
        if self.swap_at is not None and index >= self.swap_at:
            self.bank ^= 1
            self.swap_at = None
        self.open = {"discard": False, "beam": beam, "index": index, "restart": restart, "values": [],
                     "long": False, "done": False, "bank": self.bank}

    def finish_spectrum(self):
        spectrum = self.open
        if len(spectrum["values"]) < self.build.data_beats:
            self.count("CNT_SHORT")
        self.admit(spectrum)
        spectrum["done"] = True

    def close_spectrum(self):
        """A header or a disable ends the open spectrum, completing a short one."""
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
        number = spectrum["beam"]
        index = spectrum["index"]
        beam = self.beams[number]

        # fill and mask
        fill = self.registers["FILL"] & 0xFF
        values = []
        for word in spectrum["values"]:
            values += unpack_channels(word)
        values += [fill] * (build.channels - len(values))
        mask = self.masks[spectrum["bank"]]
        values = np.array([fill if mask[c] else values[c] for c in range(build.channels)], dtype=np.int64)

        # continuity
        gap = beam.previous is not None and index != beam.previous + 1
        if gap:
            self.count("CNT_GAP")
        if beam.segment is None or spectrum["restart"] or gap or beam.lost:
            self.count("CNT_RESTART")
            self.restart(number, index)
        beam.previous = index
        beam.lost = False

        segment = beam.segment
        segment.spectra[index] = values
        segment.newest = index
        self.count("CNT_PLAN_ERR", self.spectrum_errors())
        span = build.block + self.active_trials - 1
        if (index - span + 1) % build.block == 0:
            block = (index - span + 1) // build.block
            if block >= segment.first_block:
                segment.complete.append(block)

        # a block is ready once the tile of its last spectrum has closed
        while segment.complete and self.closing(segment.complete[0]) <= index:
            self.block_ready(number, segment.complete.pop(0))

    def closing(self, block):
        """Index whose arrival closes the tile of the block's last spectrum."""
        last = block * self.build.block + self.build.block + self.active_trials - 2
        return (last | 7)

    def spectrum_errors(self):
        if not hasattr(self, "_spectrum_errors") or self._spectrum_errors[0] is not self.plan:
            probe = np.zeros((self.build.channels, 1), dtype=np.int64)
            _, _, errors = stage1(self.plan, probe, ROWS_CAP[self.build.name])
            self._spectrum_errors = (self.plan, errors)
        return self._spectrum_errors[1]

    def restart_context(self, number, begun, undrained=False):
        """What the output had done when the beam's next restart comes, as a test sees it at the ports: how many of
        the beam's block sets had begun (their first header offered), and whether the leftovers of the beam's
        previous restart were still undrained."""
        beam = self.beams[number]
        beam.begun = begun
        beam.undrained = undrained

    def restart(self, number, index):
        """Restart of a beam at index: drop its open block sets that can no longer complete. A restart to a lower
        index, or one that finds the previous restart's leftovers undrained, drops every open set of the beam."""
        beam = self.beams[number]
        old = beam.segment
        previous = beam.previous
        begun, undrained = beam.begun, beam.undrained
        beam.begun, beam.undrained = None, False
        if old is not None and previous is not None:
            drop_all = index <= previous or undrained
            if drop_all and begun is not None:
                self.drop_unbegun(number, begun)
            span = self.build.block + self.active_trials - 1
            block = old.first_block
            while block * self.build.block <= previous:
                if block * self.build.block + span - 1 > previous:
                    self.drop(number, block, "CNT_DROP_RESTART", "restart")
                block += 1

            # the flush of the open tile makes the complete blocks ready, unless the new rows overwrite them or
            # the restart drops every open set
            for block in old.complete:
                if drop_all:
                    self.drop(number, block, "CNT_DROP_RESTART", "restart")
                else:
                    beam.segment = old
                    self.block_ready(number, block)
            old.complete = []
            if index <= previous:
                beam.lost_range = None
        beam.segment = Segment(start=index, first_block=-(-index // self.build.block))

    def drop_unbegun(self, number, begun):
        """The beam's ready block sets past the first begun ones never started, so they are open sets and drop."""
        mine = [item for item in self.sets if item.beam == number]
        for item in mine[begun:]:
            self.sets.remove(item)
            self.count("CNT_SETS", -1)
            self.count("CNT_SATURATE", -sum(item.saturations))
            self.count("CNT_PLAN_ERR", -sum(item.errors))
            self.drop(number, item.block, "CNT_DROP_RESTART", "restart")

    def drop(self, number, block, counter, cause):
        self.count(counter)
        self.raise_irq(IRQ_DROP)
        self.drops.append((number, block, cause))

    def block_ready(self, number, block):
        build = self.build
        beam = self.beams[number]
        segment = beam.segment
        start = block * build.block
        span = build.block + self.active_trials - 1
        lost = beam.lost_range
        if lost is not None and start > lost[1]:
            beam.lost_range = None
        if (number, block) in self.swap_blocks:
            self.swap_blocks.discard((number, block))
            self.drop(number, block, "CNT_DROP_SWAP", "swap")
            return
        if lost is not None and lost[0] <= start + span - 1 and lost[1] >= start:
            self.drop(number, block, "CNT_DROP_ERROR", "lost tile")
            return

        spectra = np.stack([segment.spectra[start + i] for i in range(span)], axis=1)
        rows, kept, _ = stage1(self.plan, spectra, ROWS_CAP[build.name])
        samples, _, saturations, errors = stage2(self.plan, rows, self.active_trials, build.cache_beats,
                                                 self.registers["OUT_OFFSET"], self.registers["OUT_SHIFT"], kept)
        saturations = [int(count) for count in saturations]
        errors = [int(count) for count in errors]
        self.sets.append(BlockSet(number, block, start, block == segment.first_block, samples.astype(np.int64),
                                  saturations, errors))
        self.count("CNT_SETS")
        self.count("CNT_SATURATE", sum(saturations))
        self.count("CNT_PLAN_ERR", sum(errors))

        for index in [index for index in segment.spectra if index < start + build.block]:
            del segment.spectra[index]

    # events seen at the ports
    def write_error(self, beam, tile):
        """A write of the beam's tile (indices 8 tile to 8 tile + 7) had an error response."""
        self.count("CNT_AXI_WERR")
        self.sticky |= STATUS_WERR
        self.raise_irq(IRQ_WERR)
        first, last = 8 * tile, 8 * tile + 7
        lost = self.beams[beam].lost_range
        self.beams[beam].lost_range = (first, last) if lost is None else (min(lost[0], first), max(lost[1], last))

    def find(self, beam, block):
        for item in reversed(self.sets):
            if item.beam == beam and item.block == block:
                return item
        raise KeyError(f"no block set {block} of beam {beam}")

    def cut(self, beam, block, sent_trials, cause, item=None):
        """The block set was cut after sent_trials trials (ring overtaken, read error, restart or disable)."""
        item = item or self.find(beam, block)
        if item.sent_trials is not None or sent_trials >= item.samples.shape[0]:
            return
        item.sent_trials = sent_trials
        item.cause = cause
        self.count("CNT_SETS", -1)
        self.count("CNT_SATURATE", -sum(item.saturations[sent_trials:]))
        self.count("CNT_PLAN_ERR", -sum(item.errors[sent_trials:]))
        if cause == CUT_DISABLE and sent_trials == 0:
            return
        self.drop(beam, block, CUT_COUNTER[cause], cause)
        if cause == CUT_READ_ERROR:
            self.read_error()

    def read_error(self):
        """A read burst with an error on a beat."""
        self.count("CNT_AXI_RERR")
        self.sticky |= STATUS_RERR
        self.raise_irq(IRQ_RERR)

    def sets_of(self, beam):
        return [item for item in self.sets if item.beam == beam]
