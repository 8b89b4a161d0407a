"""Peak detector unit tests, with the fraction and tau rounding checked in exact Fraction arithmetic"""

import math
import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

SNR_W = 20
GD_W = 9
CTX_BEATS = 64

VERDICT_CONT = 0
VERDICT_GAP = 1
VERDICT_SEED = 2

DESC_VERDICT_LSB = 77
DESC_CBANK_BIT = 79
DESC_W = 83
THR_W = 80

# A bank that has not retired this many clocks after its last slot went in counts as hung
RETIRE_TIMEOUT = 200

# templates -> levels, block, log2 tau by tau state, interior tau state, taps
BUILDS = {4: (4, 256, {1: 1}, 0, 16), 8: (6, 1024, {1: 0, 2: 1, 3: 2}, 2, 32)}


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def rounded_ratio(num, den, scale):
    """sign(num) * ((floor(scale |num| / den) + 1) >> 1), or 0 when den is 0"""
    if den == 0:
        return 0
    q = math.floor(Fraction(scale * abs(num), den))
    magnitude = (q + 1) >> 1
    return -magnitude if num < 0 else magnitude


def vertex_value(before, peak, after):
    """512 times the parabola through the three outputs, at its vertex rounded to sixteenths within one sample"""
    curvature = 2 * peak - before - after
    offset = 0
    if curvature > 0:
        offset = max(-16, min(16, rounded_ratio(after - before, 2 * curvature, 32)))
    x = Fraction(offset, 16)
    value = before * x * (x - 1) / 2 - peak * (x + 1) * (x - 1) + after * (x + 1) * x / 2
    assert (value * 512).denominator == 1
    return int(value * 512)


class Build:
    def __init__(self, dut):
        self.templates = len(dut.sel_slot_y) // SNR_W
        self.levels, self.block, self.tau_log2, self.interior, self.taps = BUILDS[self.templates]

    def slot_order(self):
        order = []
        for j in range(self.block):
            order.append((0, j))
            level = 1
            while level < self.levels and (j + 1) % (1 << level) == 0:
                order.append((level, (j + 1) // (1 << level) - 1))
                level += 1
        return order


class Reference:
    """Runs, local maxima and the interpolations as the specification states them"""

    def __init__(self, build):
        self.build = build
        self.runs = [[] for _ in range(build.levels)]
        self.previous_seed = False
        # per level: samples seen in the run, and (sample, S/N) of the last peak with an unscattered tau template
        self.seen = [0] * build.levels
        self.unscattered = [None] * build.levels
        self.shadowed = 0
        self.blocks = 0
        self.lookback_rails = 0

    def block(self, slots, verdict, det, gd_bank):
        restart = verdict != VERDICT_CONT or self.previous_seed
        seed = verdict == VERDICT_SEED
        started = set()
        candidates = []
        for number, (level, pos, y, rail) in enumerate(slots):
            if restart and level not in started:
                self.runs[level] = []
                self.seen[level] = 0
                self.unscattered[level] = None
            started.add(level)
            self.seen[level] += 1
            best = max(y)
            sample = {"y": y, "S": best, "k": y.index(best), "above": best > det, "seed": seed,
                      "gd": gd_bank[number][y.index(best)], "rail": rail, "block": self.blocks}
            run = self.runs[level]
            run.append(sample)
            if len(run) >= 3:
                before, peak, after = run[-3], run[-2], run[-1]
                if before["S"] < peak["S"] >= after["S"] and peak["above"] and not peak["seed"]:
                    found = self.candidate(level, pos, before, peak, after)
                    self.shadow(level, found)
                    candidates.append((number, found))
            del run[:-3]
        self.previous_seed = seed
        self.blocks += 1
        return candidates

    def shadow(self, level, found):
        """Drops the tau of a scattered peak that closely follows a brighter unscattered one on its level"""
        sample = self.seen[level] - 2
        if found["taus"] == 0:
            self.unscattered[level] = (sample, found["snr"])
            return
        last = self.unscattered[level]
        if last is not None and sample - last[0] <= self.build.taps // 2 and last[1] >= found["snr"]:
            found["taus"] = 0
            found["tau8"] = 0
            self.shadowed += 1

    def candidate(self, level, pos, before, peak, after):
        k = peak["k"]
        a, b, c = before["y"][k], peak["S"], after["y"][k]
        frac = rounded_ratio(c - a, 2 * (2 * b - a - c), 32)
        # The tau template is the one whose own parabola peaks highest
        values = [vertex_value(before["y"][j], peak["y"][j], after["y"][j]) for j in range(len(peak["y"]))]
        tau_template = values.index(max(values))
        state = tau_template >> 1
        if state == 0:
            tau8 = 0
        else:
            refine = 0
            if self.build.interior and state == self.build.interior:
                lower, middle, upper = values[tau_template - 2], values[tau_template], values[tau_template + 2]
                refine = rounded_ratio(upper - lower, 2 * (2 * middle - lower - upper), 16)
            tau8 = 8 * (level + self.build.tau_log2[state]) + refine
        # saturated when the window of any of the three samples held a rail
        sat = int(before["rail"] or peak["rail"] or after["rail"])
        if sat and not any(sample["rail"] for sample in (before, peak, after) if sample["block"] == self.blocks):
            self.lookback_rails += 1
        return {"level": level, "offset": pos - 1, "frac": frac, "tmpl": k, "snr": b, "gd": peak["gd"],
                "taus": state, "tau8": tau8, "sat": sat}


class PeakBench:
    def __init__(self, dut):
        self.dut = dut
        self.build = Build(dut)
        self.slots = []
        self.candidates = []
        self.retires = []
        self.clock = 0
        self.last_slot_clock = None
        self.latencies = []
        # Rail flags come from a generator of their own, so the other stimulus stays as it was
        self.rails = random.Random(31)

    async def start(self, det0, det1):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("sel_slot_valid", "sel_slot_level", "sel_slot_pos", "sel_slot_first", "sel_slot_last",
                     "sel_slot_bank", "sel_slot_desc", "sel_slot_short", "sel_slot_y", "sel_slot_gd",
                     "sel_slot_best", "sel_slot_best_k", "sel_slot_sat", "ctx_ld_valid", "ctx_ld_bank",
                     "ctx_ld_beat", "ctx_ld_data", "ctx_wb_valid", "ctx_wb_bank", "ctx_wb_beat"):
            getattr(dut, name).value = 0
        # Only the detection threshold belongs to the peak detector, the rest is noise
        dut.regs_thr_bank0.value = (random.getrandbits(THR_W) & ~0xFFFFF) | (det0 & 0xFFFFF)
        dut.regs_thr_bank1.value = (random.getrandbits(THR_W) & ~0xFFFFF) | (det1 & 0xFFFFF)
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
            self.clock += 1
            if int(dut.sel_slot_valid.value) and int(dut.sel_slot_last.value):
                self.last_slot_clock = self.clock
            if int(dut.peak_retire_valid.value):
                self.retires.append(int(dut.peak_retire_bank.value))
                if self.last_slot_clock is not None:
                    self.latencies.append(self.clock - self.last_slot_clock)
                    self.last_slot_clock = None
            if int(dut.peak_cand_valid.value):
                assert int(dut.peak_slot_valid.value), "a candidate left without its confirming slot"
                assert int(dut.peak_cnt_cand.value) == 1
                self.candidates.append((len(self.slots), {
                    "level": int(dut.peak_cand_level.value),
                    "offset": signed(int(dut.peak_cand_offset.value), 11),
                    "frac": signed(int(dut.peak_cand_frac.value), 5),
                    "tmpl": int(dut.peak_cand_tmpl.value),
                    "snr": signed(int(dut.peak_cand_snr.value), SNR_W),
                    "gd": int(dut.peak_cand_gd.value),
                    "taus": int(dut.peak_cand_taus.value),
                    "tau8": signed(int(dut.peak_cand_tau8.value), 8),
                    "sat": int(dut.peak_cand_sat.value),
                }))
                slot = (int(dut.peak_slot_level.value), int(dut.peak_slot_pos.value))
                assert slot == (self.candidates[-1][1]["level"], self.candidates[-1][1]["offset"] + 1), \
                    f"candidate not aligned with its confirming slot {slot}"
            else:
                assert int(dut.peak_cnt_cand.value) == 0
            if int(dut.peak_slot_valid.value):
                self.slots.append((int(dut.peak_slot_level.value), int(dut.peak_slot_pos.value),
                                   int(dut.peak_slot_first.value), int(dut.peak_slot_last.value),
                                   int(dut.peak_slot_bank.value)))

    def make_values(self, style, extreme=False):
        """Template outputs of one block, alternating high and low samples per level"""
        limit = (1 << (SNR_W - 1)) - 1
        span = limit if extreme else 4000
        slots = []
        for level, pos in self.build.slot_order():
            high = (pos % 2 == 0) if style == "alternate" else random.random() < 0.5
            if style == "ties":
                best = random.randint(2550, 2570)
            elif high:
                best = random.randint(2400, span)
            else:
                best = random.randint(-span, 2600)
            k = random.randrange(self.build.templates)
            y = [random.randint(max(-limit - 1, best - span), best) for _ in range(self.build.templates)]
            y[k] = best
            # rails are likelier on a level's last two samples, whose flags the next block reads back
            tail = pos >= (self.build.block >> level) - 2
            slots.append((level, pos, y, int(self.rails.random() < (0.5 if tail else 0.1))))
        return slots

    async def run_block(self, ctx_bank, slots, gd_bank, verdict, cbank, idle=0.0):
        dut = self.dut
        for number, (level, pos, y, rail) in enumerate(slots):
            while random.random() < idle:
                dut.sel_slot_valid.value = 0
                await RisingEdge(dut.clk)
            first = number == 0
            best = max(y)
            dut.sel_slot_valid.value = 1
            dut.sel_slot_level.value = level
            dut.sel_slot_pos.value = pos
            dut.sel_slot_first.value = int(first)
            dut.sel_slot_last.value = int(number == len(slots) - 1)
            dut.sel_slot_bank.value = ctx_bank
            desc = random.getrandbits(DESC_W) & ~(0x3 << DESC_VERDICT_LSB) & ~(1 << DESC_CBANK_BIT)
            if first:
                desc |= (verdict << DESC_VERDICT_LSB) | (cbank << DESC_CBANK_BIT)
            dut.sel_slot_desc.value = desc
            dut.sel_slot_y.value = sum((v & 0xFFFFF) << (SNR_W * k) for k, v in enumerate(y))
            dut.sel_slot_gd.value = sum(g << (GD_W * k) for k, g in enumerate(gd_bank[number]))
            dut.sel_slot_best.value = best & 0xFFFFF
            dut.sel_slot_best_k.value = y.index(best)
            dut.sel_slot_sat.value = rail
            await RisingEdge(dut.clk)
        dut.sel_slot_valid.value = 0

    async def wait_retire(self, count):
        """Wait until the detector has retired count banks. The bank of a series retires as its last
        slot leaves, so every candidate of that series is out by then."""
        for _ in range(RETIRE_TIMEOUT):
            if len(self.retires) >= count:
                break
            await RisingEdge(self.dut.clk)
        assert len(self.retires) >= count, f"bank {count} not retired within {RETIRE_TIMEOUT} clocks"
        assert len(set(self.latencies)) == 1, f"latency from last slot to retire varies: {self.latencies}"

    async def move_record(self, source, target):
        """Write back one bank and load its beats into the other, as the context manager does"""
        dut = self.dut
        beats = {}
        for beat in range(CTX_BEATS + 1):
            dut.ctx_wb_valid.value = int(beat < CTX_BEATS)
            dut.ctx_wb_bank.value = source
            dut.ctx_wb_beat.value = beat % CTX_BEATS
            await RisingEdge(dut.clk)
            if beat > 0:
                beats[beat - 1] = int(dut.peak_wb_data.value)
        dut.ctx_wb_valid.value = 0
        for beat in range(CTX_BEATS):
            dut.ctx_ld_valid.value = 1
            dut.ctx_ld_bank.value = target
            dut.ctx_ld_beat.value = beat
            dut.ctx_ld_data.value = beats[beat]
            await RisingEdge(dut.clk)
        dut.ctx_ld_valid.value = 0
        return beats


async def run_series(dut, plan, det, idle=0.0, extreme=False):
    bench = PeakBench(dut)
    await bench.start(det[0], det[1])
    reference = Reference(bench.build)
    bench.reference = reference
    expected = []
    offset = 0
    ctx_bank = 0
    for step, (verdict, cbank, style) in enumerate(plan):
        slots = bench.make_values(style, extreme)
        gd_bank = [[random.getrandbits(GD_W) for _ in range(bench.build.templates)] for _ in slots]
        block_expected = reference.block(slots, verdict, det[cbank], gd_bank)
        expected += [(offset + number, cand) for number, cand in block_expected]
        offset += len(slots)
        await bench.run_block(ctx_bank, slots, gd_bank, verdict, cbank, idle)
        await bench.wait_retire(step + 1)
        if step + 1 < len(plan):
            await bench.move_record(ctx_bank, 1 - ctx_bank)
            ctx_bank = 1 - ctx_bank
    dut._log.info(f"bank retired {bench.latencies[0]} clocks after the series' last slot")
    return bench, expected


def compare(dut, bench, expected):
    assert len(bench.slots) == sum(1 for _ in bench.slots)
    mismatches = 0
    for index in range(max(len(expected), len(bench.candidates))):
        want = expected[index] if index < len(expected) else None
        got = bench.candidates[index] if index < len(bench.candidates) else None
        if want != got:
            if mismatches < 5:
                dut._log.error(f"candidate {index}: got {got}, expected {want}")
            mismatches += 1
    assert mismatches == 0, f"{mismatches} candidates differ ({len(bench.candidates)} out, {len(expected)} expected)"


@cocotb.test()
async def test_fraction_rounding(dut):
    """A peak on every other sample, each fraction checked against the exact rounded ratio"""
    random.seed(21)
    plan = [(VERDICT_SEED, 0, "alternate"), (VERDICT_CONT, 0, "alternate"), (VERDICT_CONT, 0, "alternate")]
    bench, expected = await run_series(dut, plan, (2500, 2500))
    fractions = {cand["frac"] for _, cand in expected}
    assert len(expected) > 300, f"only {len(expected)} peaks in the stimulus"
    assert {-8, 8} <= fractions or len(fractions) >= 15, f"fractions reached: {sorted(fractions)}"
    if bench.build.interior:
        refined = {cand["tau8"] % 8 for _, cand in expected if cand["taus"] == bench.build.interior}
        assert len(refined) > 4, f"tau refinements reached: {sorted(refined)}"
    moved = sum(1 for _, cand in expected if cand["taus"] != cand["tmpl"] >> 1)
    assert moved > 10, f"only {moved} peaks have a tau template other than the winner"
    assert bench.reference.shadowed > 10, f"only {bench.reference.shadowed} scattered peaks were shadowed"
    saturated = sum(cand["sat"] for _, cand in expected)
    assert 0 < saturated < len(expected), f"{saturated} of {len(expected)} peaks saturated"
    compare(dut, bench, expected)
    dut._log.info(f"{len(expected)} candidates, fractions {sorted(fractions)}, {moved} with another tau template, "
                  f"{bench.reference.shadowed} shadowed")


@cocotb.test()
async def test_full_scale_and_ties(dut):
    """Full-scale outputs exercise the divider widths, near-equal ones the tie rules"""
    random.seed(22)
    plan = [(VERDICT_SEED, 0, "alternate"), (VERDICT_CONT, 1, "random"), (VERDICT_CONT, 0, "ties"),
            (VERDICT_CONT, 1, "alternate")]
    bench, expected = await run_series(dut, plan, (-300000, 2560), idle=0.2, extreme=True)
    compare(dut, bench, expected)


@cocotb.test()
async def test_restarts_and_banks(dut):
    """Gap and seed blocks restart the runs, the block after a seed too, and pending peaks keep their bank"""
    random.seed(23)
    plan = [(VERDICT_SEED, 0, "random"), (VERDICT_CONT, 0, "random"), (VERDICT_CONT, 1, "random"),
            (VERDICT_GAP, 1, "random"), (VERDICT_CONT, 0, "random"), (VERDICT_SEED, 0, "random"),
            (VERDICT_CONT, 1, "random"), (VERDICT_CONT, 0, "random")]
    bench, expected = await run_series(dut, plan, (2450, 2700))
    compare(dut, bench, expected)
    confirmed_late = sum(1 for _, cand in expected if cand["offset"] == -1)
    assert confirmed_late > 0, "no peak on a block's last sample was confirmed by the next block"
    # Rail flags of the previous block's last two samples come back through the context record
    assert bench.reference.lookback_rails > 0, "no saturated peak took its rail flag from the previous block"
    assert bench.retires == [0, 1, 0, 1, 0, 1, 0, 1]


@cocotb.test()
async def test_reset_mid_block(dut):
    """A reset in mid-block drops the candidates in flight, and a seed block started on the first
    clock after it behaves as after power-up"""
    random.seed(24)
    bench = PeakBench(dut)
    await bench.start(2500, 2500)
    slots = bench.make_values("alternate")
    gd_bank = [[random.getrandbits(GD_W) for _ in range(bench.build.templates)] for _ in slots]
    block = cocotb.start_soon(bench.run_block(0, slots, gd_bank, VERDICT_SEED, 0))
    await ClockCycles(dut.clk, 200)
    block.cancel()
    dut.rst_n.value = 0
    dut.sel_slot_valid.value = 0
    await ClockCycles(dut.clk, 3)
    await RisingEdge(dut.clk)
    bench.candidates.clear()
    bench.slots.clear()
    bench.retires.clear()
    dut.rst_n.value = 1

    reference = Reference(bench.build)
    bench.reference = reference
    expected = []
    offset = 0
    for step, verdict in enumerate((VERDICT_SEED, VERDICT_CONT)):
        slots = bench.make_values("alternate")
        gd_bank = [[random.getrandbits(GD_W) for _ in range(bench.build.templates)] for _ in slots]
        expected += [(offset + number, cand) for number, cand in reference.block(slots, verdict, 2500, gd_bank)]
        offset += len(slots)
        await bench.run_block(step, slots, gd_bank, verdict, 0)
        await bench.wait_retire(step + 1)
        if step == 0:
            await bench.move_record(0, 1)
    assert len(bench.slots) == offset, f"{len(bench.slots)} slots out after the reset, {offset} sent"
    assert len(expected) > 100
    compare(dut, bench, expected)
    assert bench.retires == [0, 1]
