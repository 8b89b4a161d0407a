"""FDMT input unit: framing, continuity, FIFO room, mask and fill, and the channel stream to the tree"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from fdmt_in_ref import COUNTERS, MASK64, InModel, Sample, read_build

WATCHDOG_CYCLES = 200000


class InBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = read_build("large" if len(dut.in_spec_beam) == 3 else "small")
        self.model = InModel(self.build)
        self.beats = deque()
        self.ops = deque()
        self.ready_chance = 1.0
        self.hold = False
        self.enable = 0
        self.beams = self.build.beams
        self.fill = 0
        self.pulses = {name: 0 for name in COUNTERS}
        self.swaps_done = 0
        self.bank_seen = 0
        self.swap_events = []
        self.new_events = []
        self.spectra = []
        self.current = None
        self.read_due = None
        self.mask_checks = 0
        self.cycle = 0
        self.open_edges = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        self.drive_idle()
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await self.release_reset()
        cocotb.start_soon(self.clock_loop())

    async def release_reset(self):
        """The unit's reset comes from the top's synchronizer, which holds the first two edges, so the
        stream is ready at the first edge after it"""
        dut = self.dut
        dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
            assert int(dut.s_axis_spec_tready.value), "stream not ready out of reset"
            assert not int(dut.in_ch_valid.value) and not int(dut.in_new_valid.value)

    async def reset(self):
        """Reset in mid-traffic: everything in flight is dropped and the expectation starts again"""
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_axis_spec_tvalid.value = 0
        self.beats.clear()
        self.ops.clear()
        await ClockCycles(dut.clk, 3)
        self.model = InModel(self.build)
        self.pulses = {name: 0 for name in COUNTERS}
        self.swaps_done = 0
        self.bank_seen = 0
        self.swap_events = []
        self.new_events = []
        self.spectra = []
        self.current = None
        self.read_due = None
        await self.release_reset()

    def drive_idle(self):
        dut = self.dut
        dut.s_axis_spec_tvalid.value = 0
        dut.s_axis_spec_tdata.value = 0
        dut.s_axis_spec_tuser.value = 0
        dut.s_axis_spec_tlast.value = 0
        dut.regs_enable.value = 0
        dut.regs_active_beams.value = self.build.beams
        dut.regs_fill.value = 0
        dut.regs_mask_we.value = 0
        dut.regs_mask_waddr.value = 0
        dut.regs_mask_wdata.value = 0
        dut.regs_mask_wstrb.value = 0
        dut.regs_mask_re.value = 0
        dut.regs_mask_raddr.value = 0
        dut.regs_mask_swap.value = 0
        dut.in_ch_ready.value = 0

    def sample(self):
        dut = self.dut
        take = bool(int(dut.s_axis_spec_tvalid.value)) and bool(int(dut.s_axis_spec_tready.value))
        tuser = int(dut.s_axis_spec_tuser.value)
        freed = bool(int(dut.in_ch_valid.value) and int(dut.in_ch_ready.value) and int(dut.in_ch_last.value))
        return Sample(
            enable=int(dut.regs_enable.value), beams=int(dut.regs_active_beams.value),
            fill=int(dut.regs_fill.value), take=take, header=bool(tuser & 1),
            tdata=int(dut.s_axis_spec_tdata.value), tuser=tuser, tlast=int(dut.s_axis_spec_tlast.value),
            freed=freed, mask_we=int(dut.regs_mask_we.value), mask_waddr=int(dut.regs_mask_waddr.value),
            mask_wdata=int(dut.regs_mask_wdata.value),
            mask_wstrb=int(dut.regs_mask_wstrb.value), swap=int(dut.regs_mask_swap.value))

    async def clock_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.open_edges = 0
                continue
            self.open_edges += 1
            if self.open_edges <= 2:
                continue
            self.cycle += 1
            assert int(dut.s_axis_spec_tready.value), "stream ready fell out of reset"
            self.check_outputs()
            if int(dut.regs_mask_re.value):
                word = int(dut.regs_mask_raddr.value)
                self.read_due = (word, self.model.inactive_word(word))
            self.model.edge(self.sample())
            self.drive()

    def check_outputs(self):
        dut = self.dut
        model = self.model
        for name in COUNTERS:
            self.pulses[name] += int(getattr(dut, f"in_cnt_{name}").value)
        bank = int(dut.in_mask_bank.value)
        self.swaps_done += int(bank != self.bank_seen)
        self.bank_seen = bank
        if int(dut.in_swap_valid.value):
            self.swap_events.append(int(dut.in_swap_index.value))
        if int(dut.in_new_valid.value):
            self.new_events.append((int(dut.in_new_beam.value), int(dut.in_new_index.value),
                                    int(dut.in_new_restart.value)))
        if self.read_due is not None:
            word, expected = self.read_due
            self.read_due = None
            seen = int(dut.in_mask_rdata.value)
            assert seen == expected, f"mask word {word} read {seen:#x}, expected {expected:#x}"
            self.mask_checks += 1
        if int(dut.in_ch_valid.value) and int(dut.in_ch_ready.value):
            if int(dut.in_ch_first.value):
                assert self.current is None, "first channel inside a spectrum"
                assert model.fifo, "channel out with no admitted spectrum"
                expected = model.fifo[0]
                seen = (int(dut.in_spec_beam.value), int(dut.in_spec_index.value), int(dut.in_spec_restart.value))
                assert seen == (expected.beam, expected.index, int(expected.restart)), \
                    f"spectrum descriptor {seen}, expected {expected.beam, expected.index, expected.restart}"
                self.current = []
            assert self.current is not None, "channel out before a first channel"
            self.current.append(int(dut.in_ch_value.value))
            if int(dut.in_ch_last.value):
                expected = model.fifo.popleft()
                assert expected.values, f"spectrum {expected.index} of beam {expected.beam} out before it closed"
                assert self.current == expected.values, \
                    f"spectrum {expected.index} of beam {expected.beam}: channels differ at " \
                    f"{[c for c in range(len(self.current)) if self.current[c] != expected.values[c]][:8]}"
                self.spectra.append(expected)
                self.current = None

    def drive(self):
        dut = self.dut
        if self.beats:
            beat = self.beats.popleft()
        else:
            beat = None
        op = self.ops.popleft() if self.ops else {}
        if isinstance(beat, dict):
            op = beat
            beat = None
        if beat is None:
            dut.s_axis_spec_tvalid.value = 0
        else:
            tuser, tdata, tlast = beat
            dut.s_axis_spec_tvalid.value = 1
            dut.s_axis_spec_tuser.value = tuser
            dut.s_axis_spec_tdata.value = tdata
            dut.s_axis_spec_tlast.value = tlast
        dut.regs_mask_we.value = op.get("mask_we", 0)
        dut.regs_mask_waddr.value = op.get("mask_waddr", 0)
        dut.regs_mask_wdata.value = op.get("mask_wdata", 0)
        dut.regs_mask_wstrb.value = op.get("mask_wstrb", 15)
        dut.regs_mask_re.value = op.get("mask_re", 0)
        dut.regs_mask_raddr.value = op.get("mask_raddr", 0)
        dut.regs_mask_swap.value = op.get("swap", 0)
        dut.regs_enable.value = self.enable
        dut.regs_active_beams.value = self.beams
        dut.regs_fill.value = self.fill
        ready = not self.hold and self.rng.random() < self.ready_chance
        dut.in_ch_ready.value = int(ready)

    # Stimulus
    def spectrum(self, beam, index, restart=False, beats=None, tlast=True, extra=0, data=None):
        build = self.build
        count = build.beats if beats is None else beats
        junk = self.rng.getrandbits(11) << 5
        self.beats.append((1 | (beam << 1) | (int(restart) << 4) | junk, index & MASK64, self.rng.getrandbits(1)))
        for number in range(count + extra):
            value = self.rng.getrandbits(64) if data is None else data
            last = int(tlast and number == count - 1)
            self.beats.append((self.rng.getrandbits(15) << 1, value, last))

    def gap(self, clocks):
        self.beats.extend([None] * clocks)

    def stray(self, count):
        for _ in range(count):
            self.beats.append((0, self.rng.getrandbits(64), self.rng.getrandbits(1)))

    def write_mask(self, word, value, strobes=15):
        self.ops.append({"mask_we": 1, "mask_waddr": word, "mask_wdata": value, "mask_wstrb": strobes})

    def read_mask(self, word):
        self.ops.append({"mask_re": 1, "mask_raddr": word})
        self.ops.append({})

    def swap(self):
        self.ops.append({"swap": 1})

    def swap_in_stream(self):
        self.beats.append({"swap": 1})

    async def settle(self, limit=WATCHDOG_CYCLES):
        """Run until the stimulus is sent and the unit has handed every spectrum to the tree"""
        dut = self.dut
        start = self.cycle
        while True:
            await RisingEdge(dut.clk)
            if not self.beats and not self.ops and not self.hold and int(dut.in_idle.value) \
                    and not self.model.fifo and self.model.header is None and self.model.beat is None:
                break
            assert self.cycle - start < limit, "the unit did not drain"
        await ClockCycles(dut.clk, 4)

    def check_totals(self):
        model = self.model
        for name in COUNTERS:
            assert self.pulses[name] == model.count[name], \
                f"counter {name}: {self.pulses[name]} pulses, expected {model.count[name]}"
        expected_new = [(s.beam, s.index, int(s.restart)) for s in model.admits]
        assert self.new_events == expected_new, "admitted spectrum events differ"
        assert self.swap_events == model.swaps, f"swap points {self.swap_events}, expected {model.swaps}"
        assert self.swaps_done == model.swaps_done, "swap landings differ"
        assert not model.fifo and self.current is None
        assert int(self.dut.in_idle.value)
        figures = ", ".join(f"{name} {model.count[name]}" for name in COUNTERS)
        self.dut._log.info(f"spectra out {len(self.spectra)}; counters {figures}; mask reads {self.mask_checks}")


async def new_bench(dut, seed):
    bench = InBench(dut, seed)
    await bench.start()
    bench.enable = 1
    await ClockCycles(dut.clk, 2)
    return bench


@cocotb.test()
async def test_stream(dut):
    """Every beam's spectra in order, back to back and with gaps, through to the tree"""
    bench = await new_bench(dut, 11)
    bench.fill = 0x5A
    beams = bench.build.beams
    for index in range(40, 52):
        for beam in range(beams):
            bench.spectrum(beam, index)
            if bench.rng.random() < 0.3:
                bench.gap(bench.rng.randint(1, 20))
        await bench.settle()
    bench.check_totals()
    assert len(bench.spectra) == 12 * beams and bench.model.count["restart"] == beams


@cocotb.test()
async def test_framing(dut):
    """Short, long, stray and out-of-range spectra, and input while disabled"""
    bench = await new_bench(dut, 12)
    bench.fill = 0xC3
    bench.ready_chance = 0.7
    build = bench.build
    steps = [lambda: bench.stray(3), lambda: bench.spectrum(0, 100), lambda: bench.spectrum(0, 101, beats=3),
             lambda: (bench.spectrum(0, 102, beats=2, tlast=False), bench.spectrum(0, 103, extra=4)),
             lambda: bench.spectrum(0, 104, tlast=False), lambda: bench.stray(2),
             lambda: bench.spectrum(0, 105, beats=1), lambda: bench.stray(5),
             lambda: (bench.spectrum(0, 106, beats=0), bench.spectrum(0, 107, beats=0, tlast=False),
                      bench.spectrum(0, 108))]
    for step in steps:
        step()
        await bench.settle()
    await bench.settle()
    bench.beams = 1
    await ClockCycles(dut.clk, 2)
    bench.spectrum(1 % build.beams, 109)
    bench.spectrum(0, 109)
    await bench.settle()
    bench.enable = 0
    await ClockCycles(dut.clk, 2)
    bench.spectrum(0, 110)
    bench.stray(3)
    await bench.settle()
    bench.enable = 1
    await ClockCycles(dut.clk, 2)
    bench.spectrum(0, 111)
    await bench.settle()
    bench.check_totals()
    counts = bench.model.count
    assert counts["short"] >= 4 and counts["long"] >= 3 and counts["range"] >= 1 and counts["discard"] >= 1


@cocotb.test()
async def test_disable_mid_spectrum(dut):
    """Clearing the enable inside a spectrum completes it with the fill value"""
    bench = await new_bench(dut, 13)
    bench.fill = 0x11
    bench.spectrum(0, 7)
    await bench.settle()
    bench.spectrum(0, 8)
    for _ in range(4):
        await RisingEdge(dut.clk)
    bench.enable = 0
    await bench.settle()
    bench.enable = 1
    await ClockCycles(dut.clk, 2)
    bench.spectrum(0, 9)
    await bench.settle()
    bench.check_totals()
    assert bench.model.count["short"] == 1 and bench.model.count["restart"] == 2


@cocotb.test()
async def test_continuity(dut):
    """Restarts from a gap, a restart flag, an index going back and a new enable"""
    bench = await new_bench(dut, 14)
    beams = bench.build.beams
    plan = [(0, 10, False), (0, 11, False), (0, 13, False), (0, 14, True), (0, 15, False), (0, 9, False),
            (0, 10, False), (0, 10, False), (0, 2**64 - 1, False), (0, 0, False)]
    for beam, index, flag in plan:
        bench.spectrum(beam % beams, index, restart=flag)
        if beams > 1:
            bench.spectrum(beams - 1, index + 1000, restart=flag)
        await bench.settle()
    bench.enable = 0
    await ClockCycles(dut.clk, 3)
    bench.enable = 1
    await ClockCycles(dut.clk, 2)
    bench.spectrum(0, 1)
    bench.spectrum(0, 2)
    await bench.settle()
    bench.check_totals()
    assert bench.model.count["gap"] >= 4


@cocotb.test()
async def test_overflow(dut):
    """A tree that stops taking channels fills the FIFO; dropped spectra restart their beams"""
    bench = await new_bench(dut, 15)
    beams = bench.build.beams
    bench.hold = True
    for index in range(3):
        for beam in range(beams):
            bench.spectrum(beam, 500 + index)
    while bench.beats:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 4)
    bench.hold = False
    await bench.settle()
    for beam in range(beams):
        bench.spectrum(beam, 503)
    await bench.settle()
    bench.check_totals()
    counts = bench.model.count
    assert counts["overflow"] == 3 * beams - bench.build.slots, f"{counts['overflow']} spectra overflowed"
    assert counts["restart"] == 2 * beams


@cocotb.test()
async def test_burst_absorbed(dut):
    """One index's spectra of every beam back to back at one beat a clock, sets spaced by the
    tree's time: nothing is lost and the stream is never held"""
    bench = await new_bench(dut, 16)
    build = bench.build
    beams = build.beams
    spacing = beams * (build.channels + 8)
    for index in range(6):
        for beam in range(beams):
            bench.spectrum(beam, 900 + index)
        bench.gap(spacing)
    await bench.settle()
    bench.check_totals()
    assert bench.model.count["overflow"] == 0 and len(bench.spectra) == 6 * beams
    dut._log.info(f"burst of {beams} spectra ({beams * (build.beats + 1)} beats) absorbed, "
                  f"sets {spacing} clocks apart")


@cocotb.test()
async def test_burst_after_short(dut):
    """As above, but the last beam's spectrum of every set is short with no tlast, so the next set's first
    header ends it. That spectrum reaches the tree only then and still holds its place while the next set
    arrives, and the set must be absorbed whole all the same."""
    bench = await new_bench(dut, 22)
    build = bench.build
    beams = build.beams
    bench.fill = 0xA5
    spacing = beams * (build.channels + 8)
    sets = 8
    for index in range(sets):
        for beam in range(beams - 1):
            bench.spectrum(beam, 300 + index)
        bench.spectrum(beams - 1, 300 + index, beats=bench.rng.randrange(build.beats), tlast=False)
        bench.gap(spacing)
    for beam in range(beams):
        bench.spectrum(beam, 300 + sets)
    await bench.settle()
    bench.check_totals()
    counts = bench.model.count
    assert counts["overflow"] == 0, f"{counts['overflow']} spectra overflowed"
    assert counts["short"] == sets and len(bench.spectra) == (sets + 1) * beams
    assert counts["restart"] == beams


@cocotb.test()
async def test_mask_swap(dut):
    """Mask writes to the inactive bank, a swap while disabled, and a swap under traffic at the next
    block boundary"""
    bench = InBench(dut, 17)
    await bench.start()
    build = bench.build
    words = build.channels // 32
    bench.fill = 0x77
    for word in range(words):
        bench.write_mask(word, bench.rng.getrandbits(32))
    for word in range(words):
        bench.read_mask(word)
    bench.swap()
    for word in range(words):
        bench.write_mask(word, bench.rng.getrandbits(32))
        bench.write_mask(word, bench.rng.getrandbits(32), strobes=bench.rng.randrange(16))
        bench.read_mask(word)
    await ClockCycles(dut.clk, 8 * words + 8)
    bench.enable = 1
    await ClockCycles(dut.clk, 2)
    block = build.block
    start = 3 * block - 3
    for index in range(start, start + 6):
        for beam in range(build.beams):
            bench.spectrum(beam, index)
        if index == start + 1:
            bench.swap_in_stream()
        await bench.settle()
    bench.swap()
    await ClockCycles(dut.clk, 4)
    bench.spectrum(0, start + 6)
    bench.spectrum(0, 7 * block + 5)
    await bench.settle()
    bench.check_totals()
    assert bench.model.swaps == [3 * block, 4 * block]
    assert bench.swaps_done == 3 and bench.mask_checks == 2 * words
    banks = [(s.index, s.bank) for s in bench.spectra if s.beam == 0]
    assert [b for i, b in banks if i < 3 * block] == [1] * 3 and [b for i, b in banks if 3 * block <= i < 4 * block] == [0] * 4


@cocotb.test()
async def test_random(dut):
    """Random mix of well-formed and broken spectra, gaps, restarts and tree stalls"""
    bench = await new_bench(dut, 18)
    build = bench.build
    bench.ready_chance = 0.6
    bench.fill = 0x3C
    bench.beams = build.beams - 1
    index = [1000 * beam for beam in range(build.beams)]
    for _ in range(120):
        beam = bench.rng.randrange(build.beams)
        choice = bench.rng.random()
        index[beam] += 1 if bench.rng.random() < 0.9 else bench.rng.randint(2, 5)
        if choice < 0.7:
            bench.spectrum(beam, index[beam], restart=bench.rng.random() < 0.05)
        elif choice < 0.8:
            bench.spectrum(beam, index[beam], beats=bench.rng.randrange(build.beats),
                           tlast=bench.rng.random() < 0.5)
        elif choice < 0.9:
            bench.spectrum(beam, index[beam], extra=bench.rng.randint(1, 3))
        else:
            bench.stray(bench.rng.randint(1, 3))
        if bench.rng.random() < 0.2:
            bench.gap(bench.rng.randint(1, 40))
        if bench.rng.random() < 0.05:
            bench.write_mask(bench.rng.randrange(build.channels // 32), bench.rng.getrandbits(32))
            bench.swap()
    await bench.settle()
    bench.check_totals()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset while spectra are in the FIFO and on the stream, then a clean run"""
    bench = await new_bench(dut, 19)
    bench.ready_chance = 0.5
    for index in range(4):
        for beam in range(bench.build.beams):
            bench.spectrum(beam, 70 + index)
    await ClockCycles(dut.clk, 3 * bench.build.beats + 5)
    await bench.reset()
    assert int(dut.in_idle.value) and not int(dut.in_mask_bank.value) and not int(dut.in_swap_pending.value)
    bench.enable = 1
    await ClockCycles(dut.clk, 2)
    for beam in range(bench.build.beams):
        bench.spectrum(beam, 80)
    await bench.settle()
    bench.check_totals()
    assert len(bench.spectra) == bench.build.beams


@cocotb.test()
async def test_swap_rules(dut):
    """A swap before the first admitted spectrum lands at once; a pending swap lands when the enable
    is cleared; a second request while pending is ignored"""
    bench = await new_bench(dut, 20)
    build = bench.build
    bench.swap()
    await ClockCycles(dut.clk, 4)
    assert int(dut.in_mask_bank.value) == 1 and not int(dut.in_swap_pending.value)
    bench.spectrum(0, 5 * build.block + 3)
    await bench.settle()
    bench.swap()
    await ClockCycles(dut.clk, 4)
    assert int(dut.in_swap_pending.value)
    bench.swap()
    await ClockCycles(dut.clk, 4)
    assert int(dut.in_swap_index.value) == 6 * build.block
    bench.enable = 0
    await bench.settle()
    await ClockCycles(dut.clk, 4)
    assert not int(dut.in_swap_pending.value) and int(dut.in_mask_bank.value) == 0
    bench.check_totals()
    assert bench.model.swaps == [6 * build.block] and bench.swaps_done == 2


@cocotb.test()
async def test_swap_boundary_carry(dut):
    """A swap boundary whose block number carries from the low half of the index into the high half,
    and one at the top of the index range"""
    bench = await new_bench(dut, 21)
    block_shift = bench.build.block.bit_length() - 1
    low = (64 - block_shift) // 2
    for index in ((1 << (block_shift + low)) - 3, (1 << 63) + (1 << (block_shift + low + 5)) - 1):
        bench.enable = 1
        await ClockCycles(dut.clk, 2)
        bench.spectrum(0, index)
        await bench.settle()
        bench.swap()
        await ClockCycles(dut.clk, 4)
        expected = ((index >> block_shift) + 1) << block_shift
        assert int(dut.in_swap_index.value) == expected, \
            f"swap boundary {int(dut.in_swap_index.value):#x} above index {index:#x}, expected {expected:#x}"
        bench.enable = 0
        await bench.settle()
    bench.check_totals()
