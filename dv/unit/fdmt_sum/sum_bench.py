"""Second-stage environment: the stage-2 plan from the specification's arithmetic, admitted spectra and
written-through updates as the input and turn units send them, an AXI read memory holding the row rings,
and a block checker against the direct sum."""

import random
from dataclasses import dataclass, field
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

MASK64 = (1 << 64) - 1

# Build sizes from the interface specification (FDMT front end, sizes and memory layout)
BUILDS = {
    "small": dict(beams=2, channels=64, trials=16, block=256, levels=3, ring=1024, rows_cap=32, cache=40),
    "large": dict(beams=8, channels=1024, trials=1024, block=1024, levels=4, ring=4096, rows_cap=1104,
                  cache=144),
}

TABLE_ROW = 8
TABLE_OFFSET = 9
RESP_OKAY = 0
RESP_SLVERR = 2


def q16(value):
    """Round half up to 16 fractional bits, on the exact rational."""
    return (65536 * value.numerator + value.denominator // 2) // value.denominator


def apply_q16(number, ratio):
    return (number * ratio + 32768) >> 16


def delay(frequency, channels, low, high):
    """D(a, b): the normalized delay between channel edges a < b, D(0, N_f) = 1."""
    f_a = frequency - low
    f_b = frequency - high
    f_n = frequency - channels
    return Fraction((f_a * f_a - f_b * f_b) * frequency * frequency * f_n * f_n,
                    f_a * f_a * f_b * f_b * (frequency * frequency - f_n * f_n))


@dataclass
class Plan:
    row_ratio: list
    offset_ratio: list
    rows: list
    base: list
    window: int


def stage2_plan(frequency, channels, levels, trials, block):
    width = 1 << levels
    subbands = channels // width
    row_ratio = []
    offset_ratio = []
    for subband in range(subbands):
        low = subband * width
        high = low + width
        row_ratio.append(q16(delay(frequency, channels, low, high)))
        offset_ratio.append(q16(delay(frequency, channels, 0, high)))
    rows = [apply_q16(trials - 1, ratio) + 1 for ratio in row_ratio]
    base = [sum(rows[:subband]) for subband in range(subbands)]
    window = 0
    for subband in range(subbands):
        for row in range(rows[subband]):
            used = [d for d in range(trials) if apply_q16(d, row_ratio[subband]) == row]
            if not used:
                continue
            first = apply_q16(used[0], offset_ratio[subband])
            last = apply_q16(used[-1], offset_ratio[subband])
            window = max(window, (block - 1 + last) // 8 - first // 8 + 1)
    return Plan(row_ratio, offset_ratio, rows, base, window)


def row_sample(beam, subband, row, index):
    """The level-K row value that the turn unit would have written for this spectrum."""
    mixed = (index * 0x2545 + row * 0x3B9 + subband * 0x1D3 + beam * 0x6F1) ^ (index >> 4) * 0x9
    return mixed & 0x3FF


@dataclass
class Block:
    beam: int
    trial: int
    index: int
    restart: int
    samples: list = field(default_factory=list)
    cycle: int = 0


class SumBench:
    def __init__(self, dut, seed=1, frequency=None, trials=None, beams=None):
        self.dut = dut
        self.random = random.Random(seed)
        self.build_name = "large" if len(dut.in_new_beam) == 3 else "small"
        build = BUILDS[self.build_name]
        self.beams = build["beams"]
        self.channels = build["channels"]
        self.block = build["block"]
        self.levels = build["levels"]
        self.ring = build["ring"]
        self.rows_cap = build["rows_cap"]
        self.cache = build["cache"]
        self.subbands = self.channels >> self.levels
        self.trials = build["trials"] if trials is None else trials
        self.active_beams = self.beams if beams is None else beams
        self.frequency = 2 * self.channels if frequency is None else frequency
        self.plan = stage2_plan(self.frequency, self.channels, self.levels, self.trials, self.block)
        self.offset = 0
        self.shift = 0
        self.base = 0x0000_0040_0000_0000
        self.enable = 1

        # admitted spectra and turn events
        self.newest = [None] * self.beams
        self.run_first = [None] * self.beams
        self.ring_index = {}
        self.new_queue = []
        self.turn_queue = []
        self.swap_queue = []
        self.pending_writes = []
        self.failed_tiles = set()
        self.written = {}
        self.run_start = {}
        self.earlier = {}
        self.write_delay = 6

        # memory
        self.error_addresses = set()
        self.latency = 100
        self.ar_ready = 1.0
        self.r_gap = 0.0
        self.bursts = []
        self.r_beat = None
        self.read_beats = 0
        self.read_bursts = 0

        # output
        self.ready = 1.0
        self.blocks = []
        self.current = None
        self.samples_out = 0
        self.busy_clocks = 0
        self.counts = {}
        self.cycle = 0
        self.errors = []
        self.hooks = []
        self.in_reset = False
        # the first reset ends before the plan load, long before the clock count starts
        self.released = -10

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def finish(self):
        assert not self.errors, "\n".join(self.errors[:20])

    # plan arithmetic of a trial
    def row_of(self, subband, trial):
        return apply_q16(trial, self.plan.row_ratio[subband])

    def offset_of(self, subband, trial):
        return apply_q16(trial, self.plan.offset_ratio[subband])

    def span_end(self, block_index):
        return block_index + self.block + self.trials - 2

    def expected(self, beam, trial, index):
        out = []
        for sample in range(self.block):
            total = 0
            for subband in range(self.subbands):
                total += row_sample(beam, subband, self.row_of(subband, trial),
                                    index + sample + self.offset_of(subband, trial))
            value = (total - self.offset) >> self.shift
            out.append(max(-32768, min(32767, value)))
        return out

    # memory of the rings
    def address_of(self, beam, row_number, index):
        return (self.base + (beam * self.rows_cap + row_number) * 2 * self.ring + (index % self.ring) * 2) & MASK64

    def read_word(self, address):
        offset = address - self.base
        row_global, within = divmod(offset, 2 * self.ring)
        beam, row_number = divmod(row_global, self.rows_cap)
        subband = max(s for s in range(self.subbands) if self.plan.base[s] <= row_number)
        row = row_number - self.plan.base[subband]
        word = 0
        for lane in range(8):
            position = within // 2 + lane
            index = self.ring_index.get((beam, position))
            value = 0 if index is None else row_sample(beam, subband, row, index)
            word |= value << (16 * lane)
        return word

    # stimulus: spectra admitted, written and reported
    def admit(self, beam, index, restart=False):
        """One spectrum of a beam: its admission, its rows in memory a few clocks later, and the
        written-through update once its tile closes, as the turn unit would send it."""
        previous = self.newest[beam]
        restart = restart or previous is None or index != previous + 1
        self.newest[beam] = index
        self.new_queue.append((beam, index, restart, previous))
        if restart:
            self.run_first[beam] = (index + self.block - 1) // self.block * self.block

    def _admitted(self, beam, index, restart, previous):
        """The spectrum's admission is on the port: schedule its memory write and turn events."""
        events = []
        if restart and previous is not None:
            events.append(("wt", beam, previous, None))
        if restart:
            events.append(("restart", beam, index, int(previous is not None and index <= previous)))
        if index % 8 == 7:
            events.append(("wt", beam, index, None))
        self.pending_writes.append((self.cycle + self.write_delay, beam, index, events))

    def lose_tile(self, beam, index):
        self.failed_tiles.add((beam, index // 8))

    def swap_at(self, boundary):
        self.swap_queue.append(boundary)

    async def admit_blocks(self, beams, first, count, spacing=4):
        """Spectra first to first + count - 1 of every beam, one index's spectra back to back."""
        for index in range(first, first + count):
            for beam in beams:
                self.admit(beam, index)
            for _ in range(spacing):
                await RisingEdge(self.dut.clk)

    # plan load and start-up
    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        self._drive_idle()
        self._drive_regs(enable=0)
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        await self.load_plan()
        cocotb.start_soon(self._run())

    async def reset(self, cycles=4):
        """Reset in mid-traffic. The memory's bursts, the turn unit's reports and every beam's run are
        forgotten with the block; the plan tables keep their contents."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            await ReadOnly()
            self._check_closed("during reset")
            await FallingEdge(dut.clk)
        self._drive_idle()
        self.new_queue = []
        self.turn_queue = []
        self.pending_writes = []
        self.bursts = []
        self.r_beat = None
        self.current = None
        self.written = {}
        self.run_start = {}
        self.earlier = {}
        self.newest = [None] * self.beams
        dut.rst_n.value = 1
        self.in_reset = False
        self.released = self.cycle

    def _check_closed(self, when):
        for name in ("m_axi_arvalid", "m_axi_rready", "sum_valid"):
            self.check(int(getattr(self.dut, name).value) == 0, f"{name} high {when}")

    async def load_plan(self):
        dut = self.dut
        entries = []
        for subband in range(self.subbands):
            entries.append((self.levels, subband, self.plan.rows[subband] << 17))
            entries.append((TABLE_ROW, subband, self.plan.row_ratio[subband]))
            entries.append((TABLE_OFFSET, subband, self.plan.offset_ratio[subband]))
        for table, entry, data in entries:
            dut.plan_we.value = 1
            dut.plan_table.value = table
            dut.plan_entry.value = entry
            dut.plan_data.value = data
            await FallingEdge(dut.clk)
        dut.plan_we.value = 0
        # the derived values settle within two rounds of the sub-bands
        for _ in range(2 * self.subbands + 8):
            await FallingEdge(dut.clk)

    def _drive_idle(self):
        dut = self.dut
        dut.plan_we.value = 0
        dut.plan_table.value = 0
        dut.plan_entry.value = 0
        dut.plan_data.value = 0
        dut.in_new_valid.value = 0
        dut.in_new_beam.value = 0
        dut.in_new_index.value = 0
        dut.in_new_restart.value = 0
        dut.in_swap_valid.value = 0
        dut.in_swap_index.value = 0
        dut.turn_wt_valid.value = 0
        dut.turn_wt_beam.value = 0
        dut.turn_wt_index.value = 0
        dut.turn_restart_valid.value = 0
        dut.turn_restart_beam.value = 0
        dut.turn_restart_index.value = 0
        dut.turn_restart_lower.value = 0
        dut.turn_lost_valid.value = 0
        dut.turn_lost_beam.value = 0
        dut.turn_lost_first.value = 0
        dut.turn_lost_last.value = 0
        dut.m_axi_arready.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_rdata.value = 0
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = 0
        dut.m_axi_rid.value = 0
        dut.sum_ready.value = 0

    def _drive_regs(self, enable=None):
        dut = self.dut
        dut.regs_enable.value = self.enable if enable is None else enable
        dut.regs_beams.value = self.active_beams
        dut.regs_trials.value = self.trials
        dut.regs_offset.value = self.offset
        dut.regs_shift.value = self.shift
        dut.regs_base.value = self.base

    async def run_until_quiet(self, quiet=3000, limit=400000):
        """Run until no sample has come out for a while and the unit is idle."""
        last = self.cycle
        seen = self.samples_out
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.samples_out != seen:
                seen = self.samples_out
                last = self.cycle
            if self.cycle - last > quiet and int(self.dut.sum_idle.value) and not self.turn_queue \
                    and not self.new_queue and not self.pending_writes:
                return
        self.check(False, "output never went quiet")

    # one pass a clock
    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            self.hooks = [hook for hook in self.hooks if not hook(self)]
            self._drive_regs()
            self._drive_events()
            self._drive_memory()
            dut.sum_ready.value = int(self.random.random() < self.ready)
            await ReadOnly()
            if self.cycle - self.released <= 1:
                self._check_closed("in the two clocks after reset")
            self._watch()

    def _drive_events(self):
        dut = self.dut
        while self.pending_writes and self.pending_writes[0][0] <= self.cycle:
            _, beam, index, events = self.pending_writes.pop(0)
            self.ring_index[(beam, index % self.ring)] = index
            for event in events:
                if event[0] == "wt" and (beam, event[2] // 8) in self.failed_tiles:
                    self.failed_tiles.discard((beam, event[2] // 8))
                    self.turn_queue.append(("lost", beam, event[2] // 8 * 8, event[2] // 8 * 8 + 7))
                self.turn_queue.append(event)
        dut.in_new_valid.value = 0
        if self.new_queue:
            beam, index, restart, previous = self.new_queue.pop(0)
            dut.in_new_valid.value = 1
            dut.in_new_beam.value = beam
            dut.in_new_index.value = index
            dut.in_new_restart.value = int(restart)
            self._admitted(beam, index, restart, previous)
        dut.in_swap_valid.value = 0
        if self.swap_queue:
            dut.in_swap_valid.value = 1
            dut.in_swap_index.value = self.swap_queue.pop(0)
        dut.turn_wt_valid.value = 0
        dut.turn_restart_valid.value = 0
        dut.turn_lost_valid.value = 0
        # the turn unit reports a tile some clocks after the spectrum is admitted
        if self.turn_queue and self.cycle % 3 == 0:
            kind, beam, value, extra = self.turn_queue.pop(0)
            if kind == "wt":
                self.written[beam] = value
                dut.turn_wt_valid.value = 1
                dut.turn_wt_beam.value = beam
                dut.turn_wt_index.value = value
            elif kind == "restart":
                self.earlier[beam] = self.written.pop(beam, None)
                self.run_start[beam] = value
                dut.turn_restart_valid.value = 1
                dut.turn_restart_beam.value = beam
                dut.turn_restart_index.value = value
                dut.turn_restart_lower.value = extra
            else:
                dut.turn_lost_valid.value = 1
                dut.turn_lost_beam.value = beam
                dut.turn_lost_first.value = value
                dut.turn_lost_last.value = extra
                # a failed tile still moves the written-through index, in the same clock
                if self.turn_queue and self.turn_queue[0][0] == "wt" and self.turn_queue[0][1] == beam:
                    _, _, index, _ = self.turn_queue.pop(0)
                    self.written[beam] = index
                    dut.turn_wt_valid.value = 1
                    dut.turn_wt_beam.value = beam
                    dut.turn_wt_index.value = index

    def _drive_memory(self):
        dut = self.dut
        dut.m_axi_arready.value = int(self.random.random() < self.ar_ready)
        if self.r_beat is None and self.bursts and self.bursts[0]["due"] <= self.cycle \
                and self.random.random() >= self.r_gap:
            burst = self.bursts[0]
            beat = burst["done"]
            address = burst["address"] + 16 * beat
            error = address in self.error_addresses
            self.r_beat = (burst, beat, address)
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rdata.value = self.read_word(address)
            dut.m_axi_rresp.value = RESP_SLVERR if error else RESP_OKAY
            dut.m_axi_rlast.value = int(beat == burst["length"] - 1)
        elif self.r_beat is None:
            dut.m_axi_rvalid.value = 0

    def _watch(self):
        dut = self.dut
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            address = int(dut.m_axi_araddr.value)
            length = int(dut.m_axi_arlen.value) + 1
            self.check(length <= 16, f"read burst of {length} beats")
            self.check(address % 16 == 0, f"read address {address:#x} not beat aligned")
            self.check(address // 4096 == (address + 16 * length - 1) // 4096,
                       f"read burst at {address:#x} crosses 4 KB")
            ring_start = (address - self.base) // (2 * self.ring)
            ring_end = (address + 16 * length - 1 - self.base) // (2 * self.ring)
            self.check(ring_start == ring_end, f"read burst at {address:#x} runs past its ring end")
            self.check(int(dut.m_axi_arsize.value) == 4 and int(dut.m_axi_arburst.value) == 1
                       and int(dut.m_axi_arid.value) == 0, "read burst shape")
            self._check_read_span(address, length)
            self.bursts.append(dict(address=address, length=length, done=0, due=self.cycle + self.latency))
            self.read_bursts += 1
        if self.r_beat is not None:
            self.check(int(dut.m_axi_rready.value) == 1, "R held back")
            burst, beat, _ = self.r_beat
            burst["done"] += 1
            self.read_beats += 1
            if burst["done"] == burst["length"]:
                self.bursts.pop(0)
            self.r_beat = None
        for name in ("sets", "drop_restart", "drop_swap", "drop_overtake", "drop_error", "drop_disable",
                     "saturate", "plan_err", "rerr"):
            if int(getattr(dut, f"sum_cnt_{name}").value):
                self.counts[name] = self.counts.get(name, 0) + 1
        if int(dut.sum_valid.value):
            self.busy_clocks += 1
        if int(dut.sum_valid.value) and int(dut.sum_ready.value):
            self._take_sample()

    def _check_read_span(self, address, length):
        """Read after write: every sample of every beat read lies within the block set's span, rounded
        out to whole beats, and the span is written through in the set's own run. That is the current
        run, or the run before for a set that the last restart kept, whose span ends below the new
        run's start."""
        dut = self.dut
        beam = int(dut.u_trial.blk_beam.value)
        start = int(dut.u_trial.blk_index.value)
        span = self.span_end(start)
        last = span // 8 * 8 + 7
        run = self.run_start.get(beam)
        if run is None or start >= run:
            written = self.written.get(beam)
        else:
            written = self.earlier.get(beam) if span < run else None
        offset = address - self.base
        row_global, within = divmod(offset, 2 * self.ring)
        self.check(row_global // self.rows_cap == beam, f"read of beam {row_global // self.rows_cap} during a set "
                   f"of beam {beam}")
        for beat in range(length):
            position = within // 2 + 8 * beat
            index = start + (position - start) % self.ring
            self.check(index + 7 <= last, f"beam {beam} set {start}: read of samples {index} to {index + 7} "
                       f"past the span's last beat")
            self.check(written is not None and span <= written,
                       f"beam {beam} set {start}: read of samples {index} to {index + 7} with the span's last "
                       f"spectrum {span} and the written-through index at {written}")

    def _take_sample(self):
        dut = self.dut
        sample = int(dut.sum_sample.value)
        sample = sample - 65536 if sample >= 32768 else sample
        self.samples_out += 1
        if int(dut.sum_first.value):
            self.check(self.current is None, "a block began inside another")
            self.current = Block(int(dut.sum_beam.value), int(dut.sum_trial.value), int(dut.sum_index.value),
                                 int(dut.sum_restart.value), cycle=self.cycle)
        if self.current is None:
            self.check(False, "a sample outside any block")
            return
        self.current.samples.append(sample)
        if int(dut.sum_last.value):
            block = self.current
            self.current = None
            self.check(len(block.samples) == self.block, f"block of {len(block.samples)} samples")
            want = self.expected(block.beam, block.trial, block.index)
            if block.samples != want:
                wrong = [i for i in range(self.block) if block.samples[i] != want[i]]
                self.check(False, f"beam {block.beam} block {block.index} trial {block.trial}: {len(wrong)} "
                           f"samples differ, first at {wrong[0]}: {block.samples[wrong[0]]} for {want[wrong[0]]}")
            self.blocks.append(block)

    # block-set views of the output
    def sets(self):
        """The block sets in output order: (beam, index, trials, restart flags)."""
        out = []
        for block in self.blocks:
            if out and out[-1][0] == block.beam and out[-1][1] == block.index and block.trial == out[-1][2][-1] + 1:
                out[-1][2].append(block.trial)
                out[-1][3].append(block.restart)
            else:
                out.append((block.beam, block.index, [block.trial], [block.restart]))
        return out

    def check_set_order(self):
        sets = self.sets()
        for beam, index, trials, restarts in sets:
            self.check(trials == list(range(len(trials))), f"beam {beam} set {index} trials {trials[:6]}...")
            self.check(len(set(restarts)) == 1, f"beam {beam} set {index} mixes first-block flags")
        for beam in range(self.beams):
            starts = [index for b, index, _, _ in sets if b == beam]
            self.check(starts == sorted(starts) and len(starts) == len(set(starts)),
                       f"beam {beam} sets out of order: {starts[:8]}")
        return sets

    def check_set_order_runs(self):
        """Set order where a restart to a lower index starts the beam's order afresh."""
        sets = self.sets()
        for beam, index, trials, restarts in sets:
            self.check(trials == list(range(len(trials))), f"beam {beam} set {index} trials {trials[:6]}...")
        return sets
