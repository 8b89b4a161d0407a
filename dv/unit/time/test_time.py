"""Time unit tests: continuity verdicts, stamps, event bundles, bank state and writeback"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from mfb_model.records import CONTEXT_TIME_FIELDS, context_time, decode_context_time, replace

VERDICT_CONT = 0
VERDICT_GAP = 1
VERDICT_SEED = 2

DESC_W = 83
DESC_INDEX_LSB = 13
DESC_VERDICT_LSB = 77

EV_START_BIT = 0
EV_CAND_BIT = 1
EV_END_BIT = 2
EV_SHORT_BIT = 3
EV_DESC_LSB = 4
EV_LEVEL_LSB = EV_DESC_LSB + DESC_W
EV_TMPL_LSB = EV_LEVEL_LSB + 3
EV_SNR_LSB = EV_TMPL_LSB + 3
EV_TOA_LSB = EV_SNR_LSB + 20
EV_TAUS_LSB = EV_TOA_LSB + 68
EV_TAU8_LSB = EV_TAUS_LSB + 2
EV_GAP_BIT = EV_TAU8_LSB + 8

TIME_BEAT = 1
INDEX_MASK = (1 << 64) - 1
TOA_MASK = (1 << 68) - 1


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def stamp(index, level, offset, frac, gd):
    """toa = (I << 4) + (((16 * offset) + frac) << L) - G, G = (gd << L) - 8 (2^L - 1), mod 2^68"""
    delay = (gd << level) - 8 * ((1 << level) - 1)
    return ((index << 4) + ((16 * offset + frac) << level) - delay) & TOA_MASK


def make_desc(rng, index, verdict):
    desc = rng.getrandbits(DESC_W)
    desc &= ~(INDEX_MASK << DESC_INDEX_LSB)
    desc |= index << DESC_INDEX_LSB
    desc &= ~(3 << DESC_VERDICT_LSB)
    return desc | (verdict << DESC_VERDICT_LSB)


class Series:
    def __init__(self, rng, bank, index, verdict, slots, levels, block, short=False, cand_rate=0.3):
        self.bank = bank
        self.index = index
        self.verdict = verdict
        self.desc = make_desc(rng, index, verdict)
        self.short = short
        self.slots = []
        for number in range(slots):
            cand = None
            if rng.random() < cand_rate:
                level = rng.randrange(levels)
                cand = {
                    "level": level,
                    "offset": rng.randint(-1, (block >> level) - 1),
                    "frac": rng.randint(-8, 8),
                    "tmpl": rng.getrandbits(3),
                    "snr": rng.getrandbits(20),
                    "gd": rng.getrandbits(9),
                    "taus": rng.getrandbits(2),
                    "tau8": rng.getrandbits(8),
                }
            self.slots.append((number == 0, number == slots - 1, cand))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.block = int(dut.BLOCK_STEP.value)
        self.levels = 6 if self.block == 1024 else 4
        self.events = []
        self.done = 0
        self.retires = []
        self.verdicts = []
        self.gaps = 0
        self.blocks = 0

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for name in (
            "ctx_chk_valid",
            "ctx_chk_bank",
            "ctx_chk_index",
            "ctx_chk_present",
            "ctx_chk_first",
            "ctx_ld_valid",
            "ctx_ld_bank",
            "ctx_ld_beat",
            "ctx_ld_data",
            "ctx_wb_valid",
            "ctx_wb_bank",
            "ctx_wb_beat",
            "peak_slot_valid",
            "peak_slot_level",
            "peak_slot_pos",
            "peak_slot_first",
            "peak_slot_last",
            "peak_slot_bank",
            "peak_slot_desc",
            "peak_slot_short",
            "peak_cand_valid",
            "peak_cand_level",
            "peak_cand_offset",
            "peak_cand_frac",
            "peak_cand_tmpl",
            "peak_cand_snr",
            "peak_cand_gd",
            "peak_cand_taus",
            "peak_cand_tau8",
        ):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.time_ev_valid.value == 1:
                self.events.append(int(dut.time_ev_data.value))
            if dut.time_slot_done.value == 1:
                self.done += 1
            if dut.time_retire_valid.value == 1:
                self.retires.append(int(dut.time_retire_bank.value))
            if dut.time_verdict_valid.value == 1:
                self.verdicts.append(int(dut.time_verdict.value))
            self.gaps += int(dut.time_cnt_gap.value)
            self.blocks += int(dut.time_cnt_block.value)

    async def load(self, bank, expect, cont, reseed=False):
        """Load record beat 1 of a bank among other beats, which the unit must ignore"""
        dut = self.dut
        await FallingEdge(dut.clk)
        for beat in (0, TIME_BEAT, 2, 63):
            data = self.rng.getrandbits(128)
            if beat == TIME_BEAT:
                data = replace(CONTEXT_TIME_FIELDS, data, expected=expect, continuous=int(cont), reseed=int(reseed))
            dut.ctx_ld_valid.value = 1
            dut.ctx_ld_bank.value = bank
            dut.ctx_ld_beat.value = beat
            dut.ctx_ld_data.value = data
            await FallingEdge(dut.clk)
        dut.ctx_ld_valid.value = 0

    async def check_verdict(self, bank, index, present, first):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.ctx_chk_valid.value = 1
        dut.ctx_chk_bank.value = bank
        dut.ctx_chk_index.value = index
        dut.ctx_chk_present.value = int(present)
        dut.ctx_chk_first.value = int(first)
        await FallingEdge(dut.clk)
        dut.ctx_chk_valid.value = 0
        count = len(self.verdicts)
        await ClockCycles(dut.clk, 3)
        assert len(self.verdicts) == count + 1, "no verdict two clocks after the check"
        return self.verdicts[-1]

    async def read_back(self, bank, beat):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.ctx_wb_valid.value = 1
        dut.ctx_wb_bank.value = bank
        dut.ctx_wb_beat.value = beat
        await FallingEdge(dut.clk)
        dut.ctx_wb_valid.value = 0
        return int(dut.time_wb_data.value)

    async def play(self, series_list, gap_chance=0.0):
        """Slots of several series back to back, as the peak detector presents them"""
        dut = self.dut
        for series in series_list:
            for first, last, cand in series.slots:
                while self.rng.random() < gap_chance:
                    await FallingEdge(dut.clk)
                    dut.peak_slot_valid.value = 0
                    dut.peak_cand_valid.value = 0
                await FallingEdge(dut.clk)
                dut.peak_slot_valid.value = 1
                dut.peak_slot_first.value = int(first)
                dut.peak_slot_last.value = int(last)
                dut.peak_slot_bank.value = series.bank
                dut.peak_slot_desc.value = series.desc if first else self.rng.getrandbits(DESC_W)
                dut.peak_slot_short.value = int(series.short and last)
                dut.peak_cand_valid.value = int(cand is not None)
                if cand is not None:
                    dut.peak_cand_level.value = cand["level"]
                    dut.peak_cand_offset.value = cand["offset"] & 0x7FF
                    dut.peak_cand_frac.value = cand["frac"] & 0x1F
                    dut.peak_cand_tmpl.value = cand["tmpl"]
                    dut.peak_cand_snr.value = cand["snr"]
                    dut.peak_cand_gd.value = cand["gd"]
                    dut.peak_cand_taus.value = cand["taus"]
                    dut.peak_cand_tau8.value = cand["tau8"]
        await FallingEdge(dut.clk)
        dut.peak_slot_valid.value = 0
        dut.peak_cand_valid.value = 0
        await ClockCycles(dut.clk, 8)

    def expected_events(self, series_list):
        events = []
        for series in series_list:
            for first, last, cand in series.slots:
                if not (first or last or cand):
                    continue
                events.append((series, first, last, cand))
        return events

    def check_events(self, series_list):
        want = self.expected_events(series_list)
        assert len(self.events) == len(want), f"{len(self.events)} bundles, {len(want)} expected"
        for number, (event, (series, first, last, cand)) in enumerate(zip(self.events, want)):
            where = f"bundle {number}"
            assert field(event, EV_START_BIT, 1) == first, f"{where}: start"
            assert field(event, EV_END_BIT, 1) == last, f"{where}: end"
            assert field(event, EV_SHORT_BIT, 1) == (last and series.short), f"{where}: short"
            assert field(event, EV_DESC_LSB, DESC_W) == series.desc, f"{where}: descriptor"
            assert field(event, EV_GAP_BIT, 1) == (series.verdict == VERDICT_GAP), f"{where}: gap"
            assert field(event, EV_CAND_BIT, 1) == (cand is not None), f"{where}: candidate"
            if cand is None:
                continue
            toa = stamp(series.index, cand["level"], cand["offset"], cand["frac"], cand["gd"])
            got = field(event, EV_TOA_LSB, 68)
            assert got == toa, f"{where}: ToA {got:#x} != {toa:#x} for {cand}"
            assert field(event, EV_LEVEL_LSB, 3) == cand["level"], f"{where}: level"
            assert field(event, EV_TMPL_LSB, 3) == cand["tmpl"], f"{where}: template"
            assert field(event, EV_SNR_LSB, 20) == cand["snr"], f"{where}: S/N"
            assert field(event, EV_TAUS_LSB, 2) == cand["taus"], f"{where}: tau state"
            assert field(event, EV_TAU8_LSB, 8) == cand["tau8"], f"{where}: tau8"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2600, unit="ps").start())
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def test_verdicts(dut):
    """Seed for an absent record or a first block, gap for a cleared bit or another index"""
    bench = await start(dut, 21)
    cases = [
        (0, 1000, True, 1000, True, False, VERDICT_CONT),
        (1, 1000, True, 1000, False, False, VERDICT_SEED),
        (0, 1000, True, 1000, True, True, VERDICT_SEED),
        (1, 1000, False, 1000, True, False, VERDICT_GAP),
        (0, 1000, True, 1001, True, False, VERDICT_GAP),
        (1, 1 << 40, True, (1 << 40) | 1000, True, False, VERDICT_GAP),
        (0, INDEX_MASK, True, INDEX_MASK, True, False, VERDICT_CONT),
        (1, 0x1_0000_0000, True, 0x0_0000_0000, True, False, VERDICT_GAP),
    ]
    for bank, expect, cont, index, present, first, want in cases:
        await bench.load(bank, expect, cont)
        got = await bench.check_verdict(bank, index, present, first)
        assert got == want, f"bank {bank} expect {expect:#x} cont {cont} index {index:#x}: {got} != {want}"

    # Loads of one bank leave the other alone
    await bench.load(0, 5000, True)
    await bench.load(1, 7000, False)
    assert await bench.check_verdict(0, 5000, True, False) == VERDICT_CONT
    assert await bench.check_verdict(1, 7000, True, False) == VERDICT_GAP


@cocotb.test()
async def test_stamps_and_bundles(dut):
    """Random candidates in back-to-back series of both banks, stamped by the identity"""
    bench = await start(dut, 22)
    rng = bench.rng
    series_list = []
    index = (1 << 64) - 3 * bench.block
    for number in range(6):
        verdict = rng.choice([VERDICT_CONT, VERDICT_GAP, VERDICT_SEED])
        series_list.append(
            Series(rng, number % 2, index, verdict, 60, bench.levels, bench.block, short=number == 3)
        )
        index = (index + bench.block) & INDEX_MASK
    await bench.play(series_list)
    bench.check_events(series_list)
    slots = sum(len(series.slots) for series in series_list)
    assert bench.done == slots, f"{bench.done} slots done, {slots} issued"
    assert bench.retires == [series.bank for series in series_list], f"retires {bench.retires}"
    assert bench.blocks == len(series_list)
    assert bench.gaps == sum(series.verdict == VERDICT_GAP for series in series_list)


@cocotb.test()
async def test_stamp_extremes(dut):
    """Offsets of -1 and the last sample, fractions of -8 and 8, the largest group delay"""
    bench = await start(dut, 23)
    rng = bench.rng
    series = Series(rng, 1, (1 << 64) - 1, VERDICT_CONT, 0, bench.levels, bench.block)
    slots = [(True, False, None)]
    for level in range(bench.levels):
        for offset in (-1, 0, (bench.block >> level) - 1):
            for frac in (-8, 0, 8):
                for gd in (0, 511):
                    cand = {
                        "level": level,
                        "offset": offset,
                        "frac": frac,
                        "tmpl": 0,
                        "snr": 0x7FFFF,
                        "gd": gd,
                        "taus": 0,
                        "tau8": 0,
                    }
                    slots.append((False, False, cand))
    slots.append((False, True, None))
    series.slots = slots
    await bench.play([series], gap_chance=0.3)
    bench.check_events([series])


@cocotb.test()
async def test_bank_writeback(dut):
    """Each bank reads back index + block and the continuity bit, zero on every other beat"""
    bench = await start(dut, 24)
    rng = bench.rng
    first = Series(rng, 0, 0xFFFF_FFFF_FFFF_FF00, VERDICT_CONT, 30, bench.levels, bench.block)
    second = Series(rng, 1, 0x0000_0001_FFFF_FF80, VERDICT_GAP, 30, bench.levels, bench.block, short=True)
    await bench.load(0, 123, False)
    await bench.load(1, 456, True)
    await bench.play([first, second])
    for series in (first, second):
        word = await bench.read_back(series.bank, TIME_BEAT)
        want = context_time(expected=series.index + bench.block, continuous=int(not series.short))
        assert word == want, f"bank {series.bank} beat 1: {word:#x} != {want:#x}"
        for beat in (0, 2, 8, 32, 63):
            assert await bench.read_back(series.bank, beat) == 0, f"bank {series.bank} beat {beat} not zero"

    # The next block of each series is continuous against what was written
    for series in (first, second):
        word = await bench.read_back(series.bank, TIME_BEAT)
        fields = decode_context_time(word)
        await bench.load(series.bank, fields["expected"], bool(fields["continuous"]))
        verdict = await bench.check_verdict(series.bank, (series.index + bench.block) & INDEX_MASK, True, False)
        want = VERDICT_GAP if series.short else VERDICT_CONT
        assert verdict == want, f"bank {series.bank}: verdict {verdict} != {want}"


@cocotb.test()
async def test_reseed(dut):
    """A present record with the reseed bit gives a seed, and only a short seed block sets the bit"""
    bench = await start(dut, 25)
    rng = bench.rng

    # Seed ahead of continuous and gap, and alike for an absent record or a first block
    cases = [
        (0, 3000, True, 3000, True, False),
        (1, 3000, False, 3000, True, False),
        (0, 3000, True, 3256, True, False),
        (1, 3000, True, 3000, False, False),
        (0, 3000, False, 3000, True, True),
    ]
    for bank, expect, cont, index, present, first in cases:
        await bench.load(bank, expect, cont, reseed=True)
        got = await bench.check_verdict(bank, index, present, first)
        assert got == VERDICT_SEED, f"bank {bank} reseed, cont {cont}, index {index}: verdict {got}"

    # One block of each kind, each bank loaded with the bit set before it runs
    index = 0x2_0000_0000 - bench.block
    kinds = [
        (VERDICT_SEED, True),
        (VERDICT_SEED, False),
        (VERDICT_GAP, True),
        (VERDICT_CONT, False),
        (VERDICT_SEED, True),
        (VERDICT_GAP, False),
    ]
    for number, (verdict, short) in enumerate(kinds):
        bank = number % 2
        series = Series(rng, bank, index, verdict, 40, bench.levels, bench.block, short=short)
        await bench.load(bank, index, True, reseed=True)
        await bench.play([series])
        word = await bench.read_back(bank, TIME_BEAT)
        reseed = int(verdict == VERDICT_SEED and short)
        want = context_time(expected=(index + bench.block) & INDEX_MASK, continuous=int(not short), reseed=reseed)
        where = f"block {number} (verdict {verdict}, short {short})"
        assert word == want, f"{where}: beat 1 {word:#x} != {want:#x}"

        # The series' next block, loaded from what was written
        fields = decode_context_time(word)
        await bench.load(bank, fields["expected"], bool(fields["continuous"]), reseed=bool(fields["reseed"]))
        verdict_next = await bench.check_verdict(bank, (index + bench.block) & INDEX_MASK, True, False)
        want_next = VERDICT_SEED if reseed else (VERDICT_GAP if short else VERDICT_CONT)
        assert verdict_next == want_next, f"{where}: next verdict {verdict_next} != {want_next}"
        index = (index + bench.block) & INDEX_MASK
