"""FDMT stage 1: initialization rows and the merge levels, row for row against the plan arithmetic"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from fdmt_tree_ref import TreeRef, make_plan, read_build

WATCHDOG_CYCLES = 400000


class TreeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = read_build("large" if len(dut.in_spec_beam) == 3 else "small")
        self.channels = deque()
        self.expected = deque()
        self.valid_chance = 1.0
        self.ready_chance = 1.0
        self.offered = None
        self.rows = None
        self.spectra_out = 0
        self.rows_checked = 0
        self.rows_unknown = 0
        self.plan_errors = 0
        self.last_times = []
        self.first_takes = []
        self.cycle = 0
        self.open_edges = 0
        self.ref = None

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.regs_plan_we.value = 0
        dut.regs_plan_table.value = 0
        dut.regs_plan_entry.value = 0
        dut.regs_plan_data.value = 0
        dut.in_ch_valid.value = 0
        dut.in_ch_value.value = 0
        dut.in_ch_first.value = 0
        dut.in_ch_last.value = 0
        dut.in_spec_beam.value = 0
        dut.in_spec_index.value = 0
        dut.in_spec_restart.value = 0
        dut.tree_row_ready.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        cocotb.start_soon(self.clock_loop())

    async def load_plan(self, plan):
        """Plan port writes, one entry a clock, while no spectrum is in the tree"""
        dut = self.dut
        self.plan = plan
        self.ref = TreeRef(self.build, plan)
        for table, entry, data in plan.entries(self.build.levels):
            dut.regs_plan_we.value = 1
            dut.regs_plan_table.value = table
            dut.regs_plan_entry.value = entry
            dut.regs_plan_data.value = data
            await RisingEdge(dut.clk)
        dut.regs_plan_we.value = 0
        await ClockCycles(dut.clk, 2)

    def spectrum(self, beam, index, restart=False, values=None):
        build = self.build
        if values is None:
            values = [self.rng.randrange(256) for _ in range(build.channels)]
        for channel, value in enumerate(values):
            self.channels.append((value, channel == 0, channel == build.channels - 1, beam, index, restart))
        rows = self.ref.spectrum(beam, index, values)
        self.expected.append((beam, index, int(restart), rows))

    async def clock_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.open_edges = 0
                continue
            self.open_edges += 1
            self.cycle += 1
            self.plan_errors += int(dut.tree_cnt_plan_err.value)
            if int(dut.in_ch_valid.value) and int(dut.in_ch_ready.value):
                if int(dut.in_ch_first.value):
                    self.first_takes.append(self.cycle)
                self.offered = None
            if int(dut.tree_row_valid.value) and int(dut.tree_row_ready.value):
                self.take_row()
            self.drive()

    def take_row(self):
        dut = self.dut
        if int(dut.tree_row_first.value):
            assert self.rows is None, "first row inside a spectrum"
            assert self.expected, "row out with no spectrum in"
            beam, index, restart, _ = self.expected[0]
            seen = (int(dut.tree_spec_beam.value), int(dut.tree_spec_index.value), int(dut.tree_spec_restart.value))
            assert seen == (beam, index, restart), f"spectrum descriptor {seen}, expected {(beam, index, restart)}"
            self.rows = []
        assert self.rows is not None, "row out before a first row"
        self.rows.append(int(dut.tree_row_value.value))
        if int(dut.tree_row_last.value):
            beam, index, _, rows = self.expected.popleft()
            assert len(self.rows) == len(rows), f"spectrum {index} of beam {beam}: {len(self.rows)} rows, " \
                f"expected {len(rows)}"
            wrong = [n for n, value in enumerate(rows) if value is not None and value != self.rows[n]]
            assert not wrong, f"spectrum {index} of beam {beam}: rows {wrong[:6]} are " \
                f"{[self.rows[n] for n in wrong[:6]]}, expected {[rows[n] for n in wrong[:6]]}"
            self.rows_checked += sum(value is not None for value in rows)
            self.rows_unknown += sum(value is None for value in rows)
            self.last_times.append(self.cycle)
            self.spectra_out += 1
            self.rows = None

    def drive(self):
        dut = self.dut
        if self.offered is None and self.channels and self.rng.random() < self.valid_chance:
            self.offered = self.channels.popleft()
        if self.offered is None:
            dut.in_ch_valid.value = 0
        else:
            value, first, last, beam, index, restart = self.offered
            dut.in_ch_valid.value = 1
            dut.in_ch_value.value = value
            dut.in_ch_first.value = int(first)
            dut.in_ch_last.value = int(last)
            dut.in_spec_beam.value = beam
            dut.in_spec_index.value = index
            dut.in_spec_restart.value = int(restart)
        dut.tree_row_ready.value = int(self.rng.random() < self.ready_chance)

    async def settle(self, limit=WATCHDOG_CYCLES):
        dut = self.dut
        start = self.cycle
        while self.expected or self.channels or self.offered is not None or not int(dut.tree_idle.value):
            await RisingEdge(dut.clk)
            assert self.cycle - start < limit, f"stage 1 did not drain, {len(self.expected)} spectra left"
        await ClockCycles(dut.clk, 4)

    def check_errors(self):
        assert self.plan_errors == self.ref.plan_errors, \
            f"{self.plan_errors} plan errors counted, expected {self.ref.plan_errors}"
        self.dut._log.info(f"{self.spectra_out} spectra, {self.rows_checked} rows checked, "
                           f"{self.rows_unknown} rows on spectra before the run, {self.plan_errors} plan errors")


async def new_bench(dut, seed, top):
    bench = TreeBench(dut, seed)
    await bench.start()
    await bench.load_plan(make_plan(bench.build, top))
    return bench


def band_tops(build):
    """The widest band, a middle one and the narrowest"""
    return [2 * build.channels, 5 * build.channels + 7, 100 * build.channels]


@cocotb.test()
async def test_rows_bands(dut):
    """Every beam's spectra in index order at three band positions, with stalls on both sides"""
    bench = TreeBench(dut, 31)
    await bench.start()
    build = bench.build
    spectra = 12 if build.channels <= 64 else 3
    for top in band_tops(build):
        await bench.load_plan(make_plan(build, top))
        bench.valid_chance = 0.8
        bench.ready_chance = 0.7
        for index in range(spectra):
            for beam in range(build.beams):
                bench.spectrum(beam, 100 + index)
        await bench.settle()
        bench.check_errors()
    assert bench.rows_checked > 0 and bench.plan_errors == 0


@cocotb.test()
async def test_one_beam(dut):
    """A single beam, so that consecutive spectra share a delay-ring bank, long enough that the
    highest rows of the last spectra are made only of spectra in the run"""
    bench = TreeBench(dut, 32)
    await bench.start()
    build = bench.build
    await bench.load_plan(make_plan(build, 2 * build.channels))
    longest = max(build.shift_cap) * 2
    for index in range(longest + 4):
        bench.spectrum(0, 7 + index)
    await bench.settle()
    bench.check_errors()
    assert bench.plan_errors == 0
    assert bench.rows_checked > bench.rows_unknown


@cocotb.test()
async def test_odd_beam_order(dut):
    """Beams in an order that puts two spectra of one bank next to each other, and index jumps with
    their restart flags carried to the output"""
    bench = TreeBench(dut, 33)
    await bench.start()
    build = bench.build
    await bench.load_plan(make_plan(build, 3 * build.channels))
    bench.ready_chance = 0.9
    plan = [(0, 10), (0, 11), (1 % build.beams, 50), (0, 12), (0, 20), (0, 21), (0, 22), (0, 5), (0, 6), (0, 7)]
    for beam, index in plan:
        bench.spectrum(beam, index, restart=index in (10, 50, 20, 5))
    await bench.settle()
    bench.check_errors()


@cocotb.test()
async def test_plan_errors(dut):
    """Operands outside their counts, shifts past the ring and rows past a capacity read as zero
    and are counted once per row; a ratio of one half puts every odd row on a rounding tie"""
    bench = TreeBench(dut, 34)
    await bench.start()
    build = bench.build
    plan = make_plan(build, 4 * build.channels)
    plan.ratio[1][0] = 65536
    plan.ratio[build.levels][2] = 32768
    plan.ratio[2][1] = 30000
    plan.rows[1][2] += 3
    plan.rows[build.levels][0] += 2
    plan.ratio[build.levels][1] = 65536
    plan.rows[build.levels][1] = build.shift_cap[build.levels] + 2
    plan.init_rows[5] = 1
    plan.rows[1][len(plan.rows[1]) - 1] = 200
    await bench.load_plan(plan)
    for index in range(6 if build.channels <= 64 else 2):
        for beam in range(build.beams):
            bench.spectrum(beam, 40 + index)
    await bench.settle()
    bench.check_errors()
    assert bench.plan_errors > 0


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset with spectra in every level, then a clean run on the plan the tables kept"""
    bench = TreeBench(dut, 35)
    await bench.start()
    build = bench.build
    plan = make_plan(build, 2 * build.channels)
    await bench.load_plan(plan)
    for index in range(3):
        for beam in range(build.beams):
            bench.spectrum(beam, 60 + index)
    await ClockCycles(dut.clk, build.channels * 3 + 50)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    bench.channels.clear()
    bench.expected.clear()
    bench.offered = None
    bench.rows = None
    bench.ref = TreeRef(build, plan)
    bench.plan_errors = 0
    dut.in_ch_valid.value = 0
    dut.rst_n.value = 1
    for _ in range(2):
        await RisingEdge(dut.clk)
        assert not int(dut.tree_row_valid.value), "row offered within two edges of reset"
    assert int(dut.tree_idle.value)
    for index in range(3):
        for beam in range(build.beams):
            bench.spectrum(beam, 90 + index)
    await bench.settle()
    bench.check_errors()
    assert bench.spectra_out >= 3 * build.beams


async def measure_rate(bench, top, beams, sets):
    """Clocks per spectrum taken and given out in steady state, each active beam's spectra back to
    back at one channel a clock"""
    build = bench.build
    plan = make_plan(build, top)
    await bench.load_plan(plan)
    bench.first_takes = []
    bench.last_times = []
    for index in range(sets):
        for beam in range(beams):
            bench.spectrum(beam, 300 + index)
    await bench.settle()
    bench.check_errors()
    steady = min(beams, 2) + 1
    takes = bench.first_takes[steady:]
    lasts = bench.last_times[steady:]
    take_period = (takes[-1] - takes[0]) / (len(takes) - 1)
    out_period = (lasts[-1] - lasts[0]) / (len(lasts) - 1)
    return sum(plan.init_rows), max(take_period, out_period)


@cocotb.test()
async def test_stage1_rate(dut):
    """Clocks per spectrum at the widest band, at the band with the most initialization rows, and
    with beam counts that put two spectra of one ring bank next to each other, against the
    specification's PLAN_ROWS[0] + 64 and the 3,072-clock share of a beam spectrum"""
    bench = TreeBench(dut, 36)
    await bench.start()
    build = bench.build
    large = build.channels > 64
    most_rows = 2264 if large else 419
    share = 24576 // build.beams
    cases = [(2 * build.channels, build.beams), (most_rows, build.beams), (most_rows, 1)]
    if large:
        cases.append((most_rows, 3))
    misses = []
    for top, beams in cases:
        rows0, period = await measure_rate(bench, top, beams, 5 if large else 12)
        limit = rows0 + 64
        dut._log.info(f"stage 1 at F = {top} with {beams} beams: PLAN_ROWS[0] = {rows0}, {period:.1f} clocks "
                      f"per spectrum, limit {limit}, share of a beam spectrum {share}")
        if period > limit:
            misses.append(f"F = {top}, {beams} beams: {period:.1f} clocks per spectrum against {limit}")
        if period > share:
            misses.append(f"F = {top}, {beams} beams: {period:.1f} clocks per spectrum against {share}")
    for miss in misses:
        dut._log.info(f"miss: {miss}")
    assert not misses


@cocotb.test()
async def test_counts_out_of_range(dut):
    """Row counts that the plan port refuses, as a table never written since power-up can hold, are
    clamped so that every channel and sub-band still gives a row"""
    bench = TreeBench(dut, 37)
    await bench.start()
    build = bench.build
    plan = make_plan(build, 3 * build.channels)
    plan.init_rows[3] = 0
    plan.init_rows[6] = 6
    plan.rows[1][1] = 0
    plan.rows[build.levels][0] = 0
    await bench.load_plan(plan)
    for index in range(6 if build.channels <= 64 else 2):
        for beam in range(build.beams):
            bench.spectrum(beam, 70 + index)
    await bench.settle()
    bench.check_errors()
    assert bench.spectra_out == len(range(6 if build.channels <= 64 else 2)) * build.beams
