"""Normalizer unit tests: scaling, median and MAD against NumPy, clipping, seeds, floors and banks"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

import norm_reference as ref
from mfb_model.records import CONTEXT_NORM_FIELDS, decode_context_norm, pack

VERDICT_CONT = 0
VERDICT_GAP = 1
VERDICT_SEED = 2
DESC_VERDICT_LSB = 77
DESC_CBANK_BIT = 79
DESC_W = 83
THR_CLIPK_LSB = 56
THR_SHIFT_LSB = 60
THR_FLOOR_LSB = 64
NORM_BEAT = 2
CTX_BEATS = 64


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def thresholds(clip_k, shift, floor):
    return (clip_k << THR_CLIPK_LSB) | (shift << THR_SHIFT_LSB) | (floor << THR_FLOOR_LSB)


class Series:
    """One series-block: raw samples, loaded statistics and its settings"""

    def __init__(self, bench, bank, verdict, cbank, stats, raw, short=False, pad_from=None):
        self.bank = bank
        self.verdict = verdict
        self.cbank = cbank
        self.stats = stats
        self.raw = raw
        self.short = short
        self.pad_from = bench.block if pad_from is None else pad_from
        self.desc = random.getrandbits(DESC_W) & ~(0x7 << DESC_VERDICT_LSB)
        self.desc |= (verdict << DESC_VERDICT_LSB) | (cbank << DESC_CBANK_BIT)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.levels = len(dut.dec_slot_data) - 15
        self.block = 256 if self.levels == 4 else 1024
        self.order = ref.slot_order(self.block, self.levels)
        self.expected = []
        self.retires = []
        self.checked = 0
        self.thr = [(0, 0, 1), (0, 0, 1)]

    async def start(self, thr0, thr1):
        # A falling reset before the first clock edge, so that no flop is sampled with its random start value
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.thr = [thr0, thr1]
        self.dut.regs_thr_bank0.value = thresholds(*thr0)
        self.dut.regs_thr_bank1.value = thresholds(*thr1)
        for name in ("dec_slot_valid", "ctx_ld_valid", "ctx_wb_valid", "dec_slot_first", "dec_slot_last"):
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, 3)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.norm_retire_valid.value):
                self.retires.append(int(self.dut.norm_retire_bank.value))
            if not int(self.dut.norm_slot_valid.value):
                continue
            assert self.expected, "a slot left the normalizer that never entered it"
            want = self.expected.pop(0)
            got = {
                "level": int(self.dut.norm_slot_level.value),
                "pos": int(self.dut.norm_slot_pos.value),
                "first": int(self.dut.norm_slot_first.value),
                "last": int(self.dut.norm_slot_last.value),
                "bank": int(self.dut.norm_slot_bank.value),
                "data": signed(int(self.dut.norm_slot_data.value), 16),
            }
            if want["first"]:
                got["desc"] = int(self.dut.norm_slot_desc.value)
            if want["last"]:
                got["short"] = int(self.dut.norm_slot_short.value)
            assert got == want, f"slot {got} expected {want}"
            self.checked += 1

    async def load(self, bank, stats):
        for beat in range(CTX_BEATS):
            self.dut.ctx_ld_valid.value = 1
            self.dut.ctx_ld_bank.value = bank
            self.dut.ctx_ld_beat.value = beat
            level = beat - NORM_BEAT
            if 0 <= level < self.levels:
                baseline, sigma, recip = stats[level]
                data = pack(CONTEXT_NORM_FIELDS, dict(baseline=baseline, sigma=sigma, recip=recip))
            else:
                data = random.getrandbits(128)
            self.dut.ctx_ld_data.value = data
            await RisingEdge(self.dut.clk)
        self.dut.ctx_ld_valid.value = 0

    async def writeback(self, bank):
        """Every beat of the bank, as the context unit reads it"""
        beats = []
        for beat in range(CTX_BEATS):
            self.dut.ctx_wb_valid.value = 1
            self.dut.ctx_wb_bank.value = bank
            self.dut.ctx_wb_beat.value = beat
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            beats.append(int(self.dut.norm_wb_data.value))
            await Timer(1, unit="ps")
        self.dut.ctx_wb_valid.value = 0
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        assert int(self.dut.norm_wb_data.value) == 0, "writeback data without a request"
        await Timer(1, unit="ps")
        return beats

    def expected_slots(self, series):
        samples = ref.level_samples(series.raw, self.levels)
        seed = series.verdict == VERDICT_SEED
        slots = []
        for index, (level, pos) in enumerate(self.order):
            x = int(samples[level][pos])
            pad = (pos + 1) << level > series.pad_from
            baseline, _, recip = series.stats[level]
            data = 0 if seed or pad else ref.scale(x, baseline, recip)
            slot = {"level": level, "pos": pos, "first": int(index == 0),
                    "last": int(index == len(self.order) - 1), "bank": series.bank, "data": data, "x": x,
                    "pad": int(pad)}
            slots.append(slot)
        return slots

    def expected_stats(self, series):
        samples = ref.level_samples(series.raw, self.levels)
        clip_k, shift, floor = self.thr[series.cbank]
        seed = series.verdict == VERDICT_SEED
        return [ref.update(samples[level], series.stats[level], seed, series.short, clip_k, shift, floor)
                for level in range(self.levels)]

    async def run_series(self, series, idle=0.0):
        """Drives every slot of a series in order; the next series may follow at once"""
        for slot in self.expected_slots(series):
            while random.random() < idle:
                self.dut.dec_slot_valid.value = 0
                await RisingEdge(self.dut.clk)
            self.dut.dec_slot_valid.value = 1
            self.dut.dec_slot_level.value = slot["level"]
            self.dut.dec_slot_pos.value = slot["pos"]
            self.dut.dec_slot_first.value = slot["first"]
            self.dut.dec_slot_last.value = slot["last"]
            self.dut.dec_slot_bank.value = series.bank
            self.dut.dec_slot_desc.value = series.desc if slot["first"] else random.getrandbits(DESC_W)
            self.dut.dec_slot_short.value = int(series.short) if slot["last"] else random.getrandbits(1)
            self.dut.dec_slot_pad.value = slot["pad"]
            self.dut.dec_slot_data.value = slot["x"] & ((1 << len(self.dut.dec_slot_data)) - 1)
            want = {key: slot[key] for key in ("level", "pos", "first", "last", "bank", "data")}
            if slot["first"]:
                want["desc"] = series.desc
            if slot["last"]:
                want["short"] = int(series.short)
            self.expected.append(want)
            await RisingEdge(self.dut.clk)
        self.dut.dec_slot_valid.value = 0

    async def retire_and_check(self, series, limit=2000):
        for _ in range(limit):
            if series.bank in self.retires:
                break
            await RisingEdge(self.dut.clk)
        assert series.bank in self.retires, f"bank {series.bank} never retired"
        self.retires.remove(series.bank)
        await RisingEdge(self.dut.clk)
        beats = await self.writeback(series.bank)
        want = self.expected_stats(series)
        for beat, data in enumerate(beats):
            level = beat - NORM_BEAT
            if 0 <= level < self.levels:
                fields = decode_context_norm(data)
                got = (fields["baseline"], fields["sigma"], fields["recip"])
                assert got == tuple(want[level]), f"level {level}: (B, S, R) {got} expected {tuple(want[level])}"
                assert pack(CONTEXT_NORM_FIELDS, fields) == data, f"level {level}: bits above R are set"
            else:
                assert data == 0, f"beat {beat} outside the normalizer range is {data:#x}"
        return want

    async def drain(self):
        for _ in range(40):
            await RisingEdge(self.dut.clk)
        assert not self.expected, f"{len(self.expected)} slots never left"


def noise(bench, sigma, baseline=0, outliers=0, step=0):
    raw = [int(round(random.gauss(baseline, sigma))) for _ in range(bench.block)]
    for _ in range(outliers):
        raw[random.randrange(bench.block)] = random.choice((-1, 1)) * random.randint(20000, 32767)
    if step:
        for index in range(bench.block // 2, bench.block):
            raw[index] += step
    return [max(-32768, min(32767, value)) for value in raw]


def stats_from(bench, baseline_raw, sigma_raw):
    """Loaded statistics that match noise of a given raw baseline and sigma at every level"""
    stats = []
    for level in range(bench.levels):
        baseline = (baseline_raw << level) << 4
        sigma = max(1, int(sigma_raw * (2 ** (level / 2))) << 4)
        stats.append((baseline, sigma, ref.reciprocal(sigma)))
    return stats


async def sequence(bench, plans, idle=0.0):
    """Runs series back to back on alternating banks and checks each writeback"""
    pending = []
    for number, plan in enumerate(plans):
        bank = number % 2
        if len(pending) == 2:
            await bench.retire_and_check(pending.pop(0))
        series = Series(bench, bank, **plan)
        await bench.load(bank, series.stats)
        pending.append(series)
        await bench.run_series(series, idle)
    while pending:
        await bench.retire_and_check(pending.pop(0))
    await bench.drain()
    assert bench.checked == len(plans) * len(bench.order)


@cocotb.test()
async def test_continuous_series(dut):
    """Noise with matching statistics, clipping on, eight series back to back"""
    bench = Bench(dut)
    await bench.start((3, 2, 16), (4, 1, 16))
    plans = []
    for number in range(8):
        plans.append(dict(verdict=random.choice((VERDICT_CONT, VERDICT_GAP)), cbank=number % 2,
                          stats=stats_from(bench, random.randint(-50, 50), 60), raw=noise(bench, 60, random.randint(-50, 50))))
    await sequence(bench, plans)


@cocotb.test()
async def test_outliers_and_steps(dut):
    """Outliers are clipped, a baseline step of more than half the set is followed"""
    bench = Bench(dut)
    await bench.start((2, 3, 4), (0, 0, 4))
    plans = []
    for number in range(6):
        raw = noise(bench, 40, 0, outliers=12) if number % 3 != 2 else noise(bench, 40, 0, step=3000)
        plans.append(dict(verdict=VERDICT_CONT, cbank=number % 2 if number < 4 else 0,
                          stats=stats_from(bench, 0, 40), raw=raw))
    await sequence(bench, plans)


@cocotb.test()
async def test_seed_and_floor(dut):
    """Seed blocks output zeros and store raw estimates, constant input stops at the floor"""
    bench = Bench(dut)
    await bench.start((3, 2, 0), (3, 2, 700))
    plans = [
        dict(verdict=VERDICT_SEED, cbank=0, stats=[(random.getrandbits(31), random.getrandbits(31), 7)] * bench.levels,
             raw=noise(bench, 100, 20)),
        dict(verdict=VERDICT_SEED, cbank=1, stats=stats_from(bench, 0, 10), raw=[123] * bench.block),
        dict(verdict=VERDICT_CONT, cbank=0, stats=stats_from(bench, 5, 3), raw=[5] * bench.block),
        dict(verdict=VERDICT_CONT, cbank=1, stats=stats_from(bench, -7, 2), raw=[-7] * bench.block),
    ]
    await sequence(bench, plans)


@cocotb.test()
async def test_short_and_padding(dut):
    """A short block keeps its loaded statistics, a short seed block stores the floor"""
    bench = Bench(dut)
    await bench.start((3, 2, 9), (2, 1, 0))
    plans = []
    for number, verdict in enumerate((VERDICT_CONT, VERDICT_SEED, VERDICT_GAP, VERDICT_CONT)):
        pad_from = random.randrange(1, bench.block)
        plans.append(dict(verdict=verdict, cbank=number % 2, stats=stats_from(bench, 3, 30),
                          raw=noise(bench, 30, 3)[:pad_from] + [0] * (bench.block - pad_from),
                          short=number != 3, pad_from=pad_from if number != 3 else None))
    await sequence(bench, plans)


@cocotb.test()
async def test_saturation_and_idle_slots(dut):
    """Full-scale samples against a small sigma saturate, with idle clocks between slots"""
    bench = Bench(dut)
    await bench.start((1, 0, 1), (5, 4, 1))
    plans = []
    for number in range(4):
        raw = [random.choice((-32768, 32767, random.randint(-32768, 32767))) for _ in range(bench.block)]
        plans.append(dict(verdict=VERDICT_CONT, cbank=number % 2, stats=stats_from(bench, 0, 1), raw=raw))
    await sequence(bench, plans, idle=0.3)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset halfway through a series with the previous series still in its statistics, then a load and a
    series from the first clock after reset"""
    bench = Bench(dut)
    await bench.start((3, 2, 16), (3, 2, 16))
    first = Series(bench, 0, VERDICT_CONT, 0, stats_from(bench, 0, 50), noise(bench, 50))
    await bench.load(0, first.stats)
    await bench.run_series(first)
    second = Series(bench, 1, VERDICT_CONT, 1, stats_from(bench, 0, 50), noise(bench, 50))
    await bench.load(1, second.stats)
    slots = bench.expected_slots(second)
    cocotb.start_soon(bench.run_series(second))
    await ClockCycles(dut.clk, len(slots) // 2)

    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    bench.expected.clear()
    for _ in range(6):
        await ReadOnly()
        assert not int(dut.norm_slot_valid.value), "a slot left during reset"
        assert not int(dut.norm_retire_valid.value), "a retire during reset"
        assert not int(dut.norm_wb_data.value), "writeback data during reset"
        await RisingEdge(dut.clk)
    # The driver of the interrupted series is still running, so wait for it before taking the slot port
    await ClockCycles(dut.clk, len(slots))
    bench.expected.clear()
    bench.retires.clear()
    dut.rst_n.value = 1

    plans = [dict(verdict=VERDICT_SEED, cbank=0, stats=stats_from(bench, 0, 50), raw=noise(bench, 50)),
             dict(verdict=VERDICT_CONT, cbank=1, stats=stats_from(bench, 2, 40), raw=noise(bench, 40, 2))]
    bench.checked = 0
    await sequence(bench, plans)
