"""Filter bank unit tests, checked against np.convolve of the same fixed-point samples"""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

SNR_W = 20
COEF_W = 12
NORM_W = 16
GD_W = 9
COEF_FRAC = 11
CTX_BEATS = 64
FIR_BEAT = 8

VERDICT_CONT = 0
VERDICT_GAP = 1
VERDICT_SEED = 2

DESC_INDEX_LSB = 13
DESC_VERDICT_LSB = 77
DESC_CBANK_BIT = 79
DESC_W = 83

# templates -> (taps, levels, block)
BUILDS = {4: (16, 4, 256), 8: (32, 6, 1024)}


class Build:
    def __init__(self, dut):
        self.templates = len(dut.fir_slot_y) // SNR_W
        self.taps, self.levels, self.block = BUILDS[self.templates]
        self.hist = self.taps - 1
        self.level_beats = (self.hist * NORM_W + 127) // 128

    def slot_order(self):
        order = []
        for j in range(self.block):
            order.append((0, j))
            level = 1
            while level < self.levels and (j + 1) % (1 << level) == 0:
                order.append((level, (j + 1) // (1 << level) - 1))
                level += 1
        return order

    def level_length(self, level):
        return self.block >> level


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def make_desc(verdict, cbank, index=0):
    desc = random.getrandbits(DESC_W)
    desc &= ~(0x3 << DESC_VERDICT_LSB) & ~(1 << DESC_CBANK_BIT) & ~(((1 << 64) - 1) << DESC_INDEX_LSB)
    return desc | (verdict << DESC_VERDICT_LSB) | (cbank << DESC_CBANK_BIT) | (index << DESC_INDEX_LSB)


class Reference:
    """Per-level history and the convolution of the filter definition"""

    def __init__(self, build):
        self.build = build
        self.history = [np.zeros(build.hist, dtype=np.int64) for _ in range(build.levels)]

    def taps_of(self, coef_raw, k):
        taps = self.build.taps
        raw = coef_raw[k]
        if k >= 2:
            return np.array(raw, dtype=np.int64)
        folded = [raw[j] if j < taps // 2 else raw[taps - 2 - j] for j in range(taps - 1)] + [0]
        return np.array(folded, dtype=np.int64)

    def block(self, samples, coef_raw, verdict):
        if verdict != VERDICT_CONT:
            self.history = [np.zeros(self.build.hist, dtype=np.int64) for _ in range(self.build.levels)]
        expected = {}
        for level in range(self.build.levels):
            x = np.array(samples[level], dtype=np.int64)
            full = np.concatenate([self.history[level], x])
            for k in range(self.build.templates):
                conv = np.convolve(full, self.taps_of(coef_raw, k))
                for pos in range(len(x)):
                    value = int(conv[self.build.hist + pos]) >> COEF_FRAC
                    expected.setdefault((level, pos), [0] * self.build.templates)[k] = sat(value, SNR_W)
            self.history[level] = full[-self.build.hist:]
        return expected

    def record_level(self, level):
        # history sample h (h = 1 the most recent) at bits 16 (h - 1)
        value = 0
        for h in range(1, self.build.hist + 1):
            value |= (int(self.history[level][-h]) & 0xFFFF) << (NORM_W * (h - 1))
        return value


class FirBench:
    def __init__(self, dut):
        self.dut = dut
        self.build = Build(dut)
        self.outputs = []
        self.retires = []
        self.coef = [[[0] * self.build.taps for _ in range(self.build.templates)] for _ in range(2)]
        self.gd = [[0] * self.build.templates for _ in range(2)]

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("regs_coef_wr_valid", "regs_coef_wr_bank", "regs_coef_wr_addr", "regs_coef_wr_data",
                     "regs_coef_rd_valid", "regs_coef_rd_bank", "regs_coef_rd_addr", "norm_slot_valid",
                     "norm_slot_level", "norm_slot_pos", "norm_slot_first", "norm_slot_last",
                     "norm_slot_bank", "norm_slot_desc", "norm_slot_short", "norm_slot_data",
                     "ctx_ld_valid", "ctx_ld_bank", "ctx_ld_beat", "ctx_ld_data", "ctx_wb_valid",
                     "ctx_wb_bank", "ctx_wb_beat"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await Timer(5, unit="ns")
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.fir_retire_valid.value):
                self.retires.append(int(dut.fir_retire_bank.value))
            if int(dut.fir_slot_valid.value):
                y = int(dut.fir_slot_y.value)
                gd = int(dut.fir_slot_gd.value)
                first = int(dut.fir_slot_first.value)
                self.outputs.append({
                    "level": int(dut.fir_slot_level.value),
                    "pos": int(dut.fir_slot_pos.value),
                    "first": first,
                    "last": int(dut.fir_slot_last.value),
                    "bank": int(dut.fir_slot_bank.value),
                    "short": int(dut.fir_slot_short.value),
                    "desc": int(dut.fir_slot_desc.value) if first else None,
                    "y": [signed(y >> (SNR_W * k), SNR_W) for k in range(self.build.templates)],
                    "gd": [(gd >> (GD_W * k)) & 0x1FF for k in range(self.build.templates)],
                })

    async def write_coef(self, bank, template, tap, value):
        dut = self.dut
        dut.regs_coef_wr_valid.value = 1
        dut.regs_coef_wr_bank.value = bank
        dut.regs_coef_wr_addr.value = (template << 5) | tap
        dut.regs_coef_wr_data.value = value & 0xFFF
        await RisingEdge(dut.clk)
        dut.regs_coef_wr_valid.value = 0
        self.coef[bank][template][tap] = signed(value, COEF_W)

    async def write_gd(self, bank, template, value):
        dut = self.dut
        dut.regs_coef_wr_valid.value = 1
        dut.regs_coef_wr_bank.value = bank
        dut.regs_coef_wr_addr.value = 0x100 | (template << 5)
        dut.regs_coef_wr_data.value = value
        await RisingEdge(dut.clk)
        dut.regs_coef_wr_valid.value = 0
        self.gd[bank][template] = value & 0x1FF

    async def read_window(self, bank, addr):
        dut = self.dut
        dut.regs_coef_rd_valid.value = 1
        dut.regs_coef_rd_bank.value = bank
        dut.regs_coef_rd_addr.value = addr
        await RisingEdge(dut.clk)
        dut.regs_coef_rd_valid.value = 0
        await RisingEdge(dut.clk)
        return int(dut.fir_coef_rd_data.value)

    async def load_bank(self, bank, scale=1.0):
        """Random coefficients and group delays; upper taps of the folded templates hold junk"""
        for k in range(self.build.templates):
            for j in range(self.build.taps):
                await self.write_coef(bank, k, j, int(random.randint(-2048, 2047) * scale))
            await self.write_gd(bank, k, random.randint(0, 511))

    async def run_block(self, ctx_bank, samples, verdict, cbank, idle=0.0, short=0):
        dut = self.dut
        order = self.build.slot_order()
        for number, (level, pos) in enumerate(order):
            while random.random() < idle:
                dut.norm_slot_valid.value = 0
                await RisingEdge(dut.clk)
            first = number == 0
            last = number == len(order) - 1
            dut.norm_slot_valid.value = 1
            dut.norm_slot_level.value = level
            dut.norm_slot_pos.value = pos
            dut.norm_slot_first.value = int(first)
            dut.norm_slot_last.value = int(last)
            dut.norm_slot_bank.value = ctx_bank
            dut.norm_slot_desc.value = make_desc(verdict, cbank, number) if first else random.getrandbits(DESC_W)
            dut.norm_slot_short.value = short if last else 0
            dut.norm_slot_data.value = samples[level][pos] & 0xFFFF
            await RisingEdge(dut.clk)
        dut.norm_slot_valid.value = 0

    async def drain(self):
        await ClockCycles(self.dut.clk, 20)

    async def writeback(self, ctx_bank):
        """Every beat of the record, read one clock after its request"""
        dut = self.dut
        beats = {}
        for beat in range(CTX_BEATS + 1):
            if beat < CTX_BEATS:
                dut.ctx_wb_valid.value = 1
                dut.ctx_wb_bank.value = ctx_bank
                dut.ctx_wb_beat.value = beat
            else:
                dut.ctx_wb_valid.value = 0
            await RisingEdge(dut.clk)
            if beat > 0:
                beats[beat - 1] = int(dut.fir_wb_data.value)
        return beats

    async def load_record(self, ctx_bank, beats):
        dut = self.dut
        for beat in range(CTX_BEATS):
            dut.ctx_ld_valid.value = 1
            dut.ctx_ld_bank.value = ctx_bank
            dut.ctx_ld_beat.value = beat
            dut.ctx_ld_data.value = beats.get(beat, random.getrandbits(128))
            await RisingEdge(dut.clk)
        dut.ctx_ld_valid.value = 0

    def random_samples(self, amplitude):
        return [[random.randint(-amplitude, amplitude) for _ in range(self.build.level_length(level))]
                for level in range(self.build.levels)]

    def level_record(self, beats, level):
        value = 0
        for index in range(self.build.level_beats):
            value |= beats[FIR_BEAT + level * self.build.level_beats + index] << (128 * index)
        return value

    def check_block(self, expected, ctx_bank, verdict, cbank):
        slots = len(self.build.slot_order())
        got = self.outputs[:slots]
        del self.outputs[:slots]
        assert len(got) == slots, f"{len(got)} slots out, {slots} expected"
        assert got[0]["first"] == 1 and got[-1]["last"] == 1
        desc = got[0]["desc"]
        assert (desc >> DESC_VERDICT_LSB) & 3 == verdict
        assert (desc >> DESC_CBANK_BIT) & 1 == cbank
        mismatches = 0
        for out, (level, pos) in zip(got, self.build.slot_order()):
            assert (out["level"], out["pos"]) == (level, pos)
            assert out["bank"] == ctx_bank
            assert out["gd"] == self.gd[cbank], f"group delays {out['gd']} for bank {cbank}"
            if out["y"] != expected[(level, pos)]:
                if mismatches < 5:
                    self.dut._log.error(f"L{level} p{pos}: got {out['y']} expected {expected[(level, pos)]}")
                mismatches += 1
        assert mismatches == 0, f"{mismatches} slots differ from the convolution"


async def setup(dut):
    bench = FirBench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def test_convolution_and_continuity(dut):
    """Seed, then continuous blocks with idle slots, against the convolution with carried history"""
    random.seed(11)
    bench = await setup(dut)
    await bench.load_bank(0)
    reference = Reference(bench.build)

    for number, verdict in enumerate((VERDICT_SEED, VERDICT_CONT, VERDICT_CONT)):
        samples = bench.random_samples(3000)
        expected = reference.block(samples, bench.coef[0], verdict)
        await bench.run_block(0, samples, verdict, 0, idle=0.3 if number == 1 else 0.0)
        await bench.drain()
        bench.check_block(expected, 0, verdict, 0)
    assert bench.retires == [0, 0, 0]


@cocotb.test()
async def test_folding_and_saturation(dut):
    """Full-scale samples and coefficients saturate, and the folded templates ignore their upper taps"""
    random.seed(12)
    bench = await setup(dut)
    await bench.load_bank(0)
    # The most negative coefficient against a run of the most negative samples is the one
    # product sum that overflows 20 bits with 16 taps
    for j in range(bench.build.taps):
        await bench.write_coef(0, 3, j, -2048)
        await bench.write_coef(0, 2, j, 2047)
    reference = Reference(bench.build)
    samples = bench.random_samples(32767)
    samples[0][40:80] = [-32768] * 40
    samples[0][100:140] = [32767] * 40
    samples[1][10:40] = [-32768] * 30
    expected = reference.block(samples, bench.coef[0], VERDICT_SEED)
    saturated = sum(1 for y in expected.values() for v in y if abs(v) >= (1 << (SNR_W - 1)) - 1)
    assert saturated > 0, "the stimulus must reach saturation"
    await bench.run_block(0, samples, VERDICT_SEED, 0)
    await bench.drain()
    bench.check_block(expected, 0, VERDICT_SEED, 0)

    # Changing only the ignored upper taps of a folded template must not change its output
    for k in range(2):
        for j in range(bench.build.taps // 2, bench.build.taps):
            await bench.write_coef(0, k, j, random.randint(-2048, 2047))
    samples = bench.random_samples(5000)
    expected = reference.block(samples, bench.coef[0], VERDICT_CONT)
    await bench.run_block(0, samples, VERDICT_CONT, 0)
    await bench.drain()
    bench.check_block(expected, 0, VERDICT_CONT, 0)


@cocotb.test()
async def test_bank_select_and_window(dut):
    """Each block set uses its own coefficient bank and group delays, and the window reads back"""
    random.seed(13)
    bench = await setup(dut)
    await bench.load_bank(0)
    await bench.load_bank(1)

    for _ in range(20):
        bank = random.randint(0, 1)
        k = random.randrange(bench.build.templates)
        j = random.randrange(bench.build.taps)
        value = await bench.read_window(bank, (k << 5) | j)
        assert value == bench.coef[bank][k][j] & 0xFFF, f"coefficient {bank}/{k}/{j} read {value:#x}"
        value = await bench.read_window(bank, 0x100 | (k << 5))
        assert value == bench.gd[bank][k], f"group delay {bank}/{k} read {value:#x}"

    reference = Reference(bench.build)
    for verdict, cbank in ((VERDICT_SEED, 1), (VERDICT_CONT, 0), (VERDICT_CONT, 1)):
        samples = bench.random_samples(4000)
        expected = reference.block(samples, bench.coef[cbank], verdict)
        await bench.run_block(0, samples, verdict, cbank)
        await bench.drain()
        bench.check_block(expected, 0, verdict, cbank)


@cocotb.test()
async def test_gap_clears_history(dut):
    """A gap block filters against zero history in every level, a continuous one does not"""
    random.seed(14)
    bench = await setup(dut)
    await bench.load_bank(0)
    reference = Reference(bench.build)
    for verdict in (VERDICT_SEED, VERDICT_CONT, VERDICT_GAP, VERDICT_CONT):
        samples = bench.random_samples(6000)
        expected = reference.block(samples, bench.coef[0], verdict)
        await bench.run_block(1, samples, verdict, 0)
        await bench.drain()
        bench.check_block(expected, 1, verdict, 0)
    assert bench.retires == [1, 1, 1, 1]


@cocotb.test()
async def test_context_round_trip(dut):
    """The history written back from one bank and loaded into the other carries the series on"""
    random.seed(15)
    bench = await setup(dut)
    await bench.load_bank(0)
    reference = Reference(bench.build)

    samples = bench.random_samples(5000)
    expected = reference.block(samples, bench.coef[0], VERDICT_SEED)
    await bench.run_block(0, samples, VERDICT_SEED, 0)
    await bench.drain()
    bench.check_block(expected, 0, VERDICT_SEED, 0)

    beats = await bench.writeback(0)
    first = FIR_BEAT
    end = FIR_BEAT + bench.build.levels * bench.build.level_beats
    for beat, value in beats.items():
        if not first <= beat < end:
            assert value == 0, f"beat {beat} outside the filter's range reads {value:#x}"
    for level in range(bench.build.levels):
        assert bench.level_record(beats, level) == reference.record_level(level), f"level {level} history"

    # Load bank 1 while bank 0 runs a block of another series, then continue the first series
    other = Reference(bench.build)
    other_samples = bench.random_samples(5000)
    other_expected = other.block(other_samples, bench.coef[0], VERDICT_SEED)
    owned = {beat: beats[beat] for beat in range(first, end)}
    load = cocotb.start_soon(bench.load_record(1, owned))
    await bench.run_block(0, other_samples, VERDICT_SEED, 0)
    await load
    await bench.drain()
    bench.check_block(other_expected, 0, VERDICT_SEED, 0)

    samples = bench.random_samples(5000)
    expected = reference.block(samples, bench.coef[0], VERDICT_CONT)
    await bench.run_block(1, samples, VERDICT_CONT, 0)
    await bench.drain()
    bench.check_block(expected, 1, VERDICT_CONT, 0)
    assert bench.retires == [0, 0, 1]


@cocotb.test()
async def test_back_to_back_series(dut):
    """Series follow each other with no idle slot, alternating context banks"""
    random.seed(16)
    bench = await setup(dut)
    await bench.load_bank(0)
    await bench.load_bank(1)
    references = [Reference(bench.build), Reference(bench.build)]
    plan = [(0, VERDICT_SEED, 0), (1, VERDICT_SEED, 1), (0, VERDICT_CONT, 0), (1, VERDICT_GAP, 1),
            (0, VERDICT_CONT, 1)]
    expected = []
    for ctx_bank, verdict, cbank in plan:
        samples = bench.random_samples(8000)
        expected.append(references[ctx_bank].block(samples, bench.coef[cbank], verdict))
        await bench.run_block(ctx_bank, samples, verdict, cbank)
    await bench.drain()
    for (ctx_bank, verdict, cbank), block_expected in zip(plan, expected):
        bench.check_block(block_expected, ctx_bank, verdict, cbank)
    assert bench.retires == [ctx_bank for ctx_bank, _, _ in plan]


@cocotb.test()
async def test_reset_mid_block(dut):
    """A reset in mid-block flushes the pipeline and clears both coefficient banks, and the window
    accepts a write on the first clock after it"""
    random.seed(17)
    bench = await setup(dut)
    await bench.load_bank(0)
    await bench.load_bank(1)
    samples = bench.random_samples(5000)
    block = cocotb.start_soon(bench.run_block(0, samples, VERDICT_SEED, 0))
    await ClockCycles(dut.clk, 150)
    block.cancel()
    dut.rst_n.value = 0
    dut.norm_slot_valid.value = 0
    await ClockCycles(dut.clk, 3)
    bench.outputs.clear()
    bench.retires.clear()
    dut.rst_n.value = 1
    await bench.write_coef(1, 1, 3, 0x5A5)
    await ClockCycles(dut.clk, 20)
    assert bench.outputs == [], "slots from before the reset came out after it"

    assert await bench.read_window(1, (1 << 5) | 3) == 0x5A5
    for bank in range(2):
        for k in range(bench.build.templates):
            assert await bench.read_window(bank, 0x100 | (k << 5)) == 0, f"group delay {bank}/{k} kept"
            for j in range(bench.build.taps):
                if (bank, k, j) != (1, 1, 3):
                    assert await bench.read_window(bank, (k << 5) | j) == 0, f"coefficient {bank}/{k}/{j} kept"

    bench.coef = [[[0] * bench.build.taps for _ in range(bench.build.templates)] for _ in range(2)]
    bench.gd = [[0] * bench.build.templates for _ in range(2)]
    await bench.load_bank(0)
    reference = Reference(bench.build)
    samples = bench.random_samples(5000)
    expected = reference.block(samples, bench.coef[0], VERDICT_SEED)
    await bench.run_block(0, samples, VERDICT_SEED, 0)
    await bench.drain()
    bench.check_block(expected, 0, VERDICT_SEED, 0)
    assert bench.retires == [0]


@cocotb.test()
async def test_inactive_bank_write_under_traffic(dut):
    """Rewriting the other coefficient bank while a block runs changes nothing until a block set uses it"""
    random.seed(18)
    bench = await setup(dut)
    await bench.load_bank(0)
    await bench.load_bank(1)
    reference = Reference(bench.build)

    samples = bench.random_samples(5000)
    expected = reference.block(samples, bench.coef[0], VERDICT_SEED)
    block = cocotb.start_soon(bench.run_block(0, samples, VERDICT_SEED, 0))
    await ClockCycles(dut.clk, 20)
    await bench.load_bank(1)
    await block
    await bench.drain()
    bench.check_block(expected, 0, VERDICT_SEED, 0)

    samples = bench.random_samples(5000)
    expected = reference.block(samples, bench.coef[1], VERDICT_CONT)
    await bench.run_block(0, samples, VERDICT_CONT, 1)
    await bench.drain()
    bench.check_block(expected, 0, VERDICT_CONT, 1)
