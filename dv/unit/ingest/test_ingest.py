"""Ingest unit tests: framing, block sets, sample and header FIFOs, disable and reset"""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

DESC_BEAM_LSB = 0
DESC_TRIAL_LSB = 3
DESC_INDEX_LSB = 13
DESC_VERDICT_LSB = 77
DESC_CBANK_BIT = 79
DESC_BSET_START_BIT = 80
DESC_BSET_END_BIT = 81
DESC_BREAK_BIT = 82

COUNTERS = ("short", "long", "range", "order", "missing", "bset_start")


def header_user(beam, trial, first=False):
    return 1 | (beam << 1) | (trial << 4) | (int(first) << 14)


def decode_desc(desc, first):
    return {
        "beam": (desc >> DESC_BEAM_LSB) & 0x7,
        "trial": (desc >> DESC_TRIAL_LSB) & 0x3FF,
        "index": (desc >> DESC_INDEX_LSB) & ((1 << 64) - 1),
        "verdict": (desc >> DESC_VERDICT_LSB) & 0x3,
        "cbank": (desc >> DESC_CBANK_BIT) & 1,
        "start": (desc >> DESC_BSET_START_BIT) & 1,
        "end": (desc >> DESC_BSET_END_BIT) & 1,
        "break": (desc >> DESC_BREAK_BIT) & 1,
        "first": int(first),
    }


@dataclass
class Beat:
    data: int
    user: int
    last: bool = False

    @property
    def header(self):
        return bool(self.user & 1)


def block_beats(beats_per_block, rng, beam, trial, index, data_beats=None, tlast=True, first=False):
    """One header and its data beats, cut to data_beats when given"""
    count = beats_per_block if data_beats is None else data_beats
    out = [Beat(index, header_user(beam, trial, first))]
    for n in range(count):
        out.append(Beat(rng.getrandbits(64), rng.getrandbits(15) << 1, tlast and n == count - 1))
    return out


@dataclass
class IngestModel:
    """Framing and block-set rules of the interface specification"""

    beams: int
    trials: int
    beats_per_block: int
    headers: list = field(default_factory=list)
    samples: list = field(default_factory=list)
    counters: dict = field(default_factory=lambda: {name: 0 for name in COUNTERS})
    state: str = "none"
    count: int = 0
    bset: dict = None

    def push(self, data, pad):
        last = self.count == self.beats_per_block - 1
        self.samples.append((data, pad, last, pad and last))
        self.count += 1

    def cut_short(self):
        self.counters["short"] += 1
        while self.count < self.beats_per_block:
            self.push(0, True)
        self.state = "none"

    def beat(self, beat, bank_next=0):
        if beat.header:
            self.header(beat, bank_next)
        elif self.state == "accept":
            self.push(beat.data, False)
            if self.count == self.beats_per_block:
                self.state = "none"
            elif beat.last:
                self.cut_short()
        elif self.state == "none":
            self.counters["long"] += 1
            self.state = "drop"

    def header(self, beat, bank_next):
        if self.state == "accept":
            self.cut_short()
        beam = (beat.user >> 1) & 0x7
        trial = (beat.user >> 4) & 0x3FF
        first = (beat.user >> 14) & 1
        index = beat.data
        if beam >= self.beams or trial >= self.trials:
            self.counters["range"] += 1
            self.state = "drop"
            return
        open_set = self.bset
        if (
            open_set is not None
            and beam == open_set["beam"]
            and trial > open_set["last"]
            and index == open_set["index"]
        ):
            self.counters["missing"] += trial - open_set["last"] - 1
            start, brk, bank = 0, open_set["break"], open_set["bank"]
        else:
            # A header counts at most one order error, and the set it opens is flagged with it
            brk = int(open_set is not None or trial != 0)
            self.counters["order"] += brk
            if open_set is not None:
                self.counters["missing"] += self.trials - 1 - open_set["last"]
            self.counters["missing"] += trial
            self.counters["bset_start"] += 1
            start, bank = 1, bank_next
        end = int(trial == self.trials - 1)
        self.bset = None if end else {"beam": beam, "last": trial, "index": index, "break": brk, "bank": bank}
        self.headers.append(
            {
                "beam": beam,
                "trial": trial,
                "index": index,
                "verdict": 0,
                "cbank": bank,
                "start": start,
                "end": end,
                "break": brk,
                "first": first,
            }
        )
        self.state = "accept"
        self.count = 0

    def flush(self):
        self.bset = None


class Bench:
    def __init__(self, dut, seed, beams=2, trials=5):
        self.dut = dut
        self.rng = random.Random(seed)
        self.beats_per_block = int(dut.BEATS.value)
        self.beams = beams
        self.trials = trials
        self.headers = []
        self.samples = []
        self.counters = {name: 0 for name in COUNTERS}
        self.valid_gap = 0.2
        self.hdr_stall = 0.3
        self.smp_stall = 0.3
        self.sent = 0
        self.fifo_peak = 0
        self.stall_limit = 5000

    def model(self):
        return IngestModel(self.beams, self.trials, self.beats_per_block)

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tlast.value = 0
        dut.regs_enable.value = 1
        dut.regs_active_beams.value = self.beams
        dut.regs_active_trials.value = self.trials
        dut.regs_bank_next.value = 0
        dut.regs_flush.value = 0
        dut.ingest_hdr_ready.value = 0
        dut.ingest_smp_ready.value = 0
        # A reset already low at time zero has no falling edge, so the first clock applies it
        await RisingEdge(dut.clk)
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert dut.s_axis_tready.value == 0, "tready high in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def start_monitors(self):
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.rst_n.value == 0:
                continue
            hdr_ready = self.rng.random() >= self.hdr_stall
            smp_ready = self.rng.random() >= self.smp_stall
            dut.ingest_hdr_ready.value = int(hdr_ready)
            dut.ingest_smp_ready.value = int(smp_ready)
            await RisingEdge(dut.clk)
            if dut.ingest_hdr_valid.value == 1 and hdr_ready:
                self.headers.append(decode_desc(int(dut.ingest_hdr_desc.value), dut.ingest_hdr_first.value))
            if dut.ingest_smp_valid.value == 1 and smp_ready:
                self.samples.append(
                    (
                        int(dut.ingest_smp_data.value),
                        bool(dut.ingest_smp_pad.value),
                        bool(dut.ingest_smp_last.value),
                        bool(dut.ingest_smp_short.value),
                    )
                )
            for name in ("short", "long", "range", "order"):
                self.counters[name] += int(getattr(dut, f"ingest_cnt_{name}").value)
            self.counters["missing"] += int(dut.ingest_cnt_missing.value)
            self.counters["bset_start"] += int(dut.ingest_bset_start.value)
            self.fifo_peak = max(self.fifo_peak, int(dut.smp_count.value))

    async def send(self, beats):
        dut = self.dut
        for beat in beats:
            while self.rng.random() < self.valid_gap:
                dut.s_axis_tvalid.value = 0
                await RisingEdge(dut.clk)
            dut.s_axis_tvalid.value = 1
            dut.s_axis_tdata.value = beat.data
            dut.s_axis_tuser.value = beat.user
            dut.s_axis_tlast.value = int(beat.last)
            for _ in range(self.stall_limit):
                await RisingEdge(dut.clk)
                if dut.s_axis_tready.value == 1:
                    break
            else:
                raise AssertionError(f"beat {self.sent} not taken in {self.stall_limit} clocks")
            self.sent += 1
        dut.s_axis_tvalid.value = 0

    async def flush(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.regs_flush.value = 1
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.regs_flush.value = 0

    async def drain(self, limit=20000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if self.dut.ingest_idle.value == 1:
                await ClockCycles(self.dut.clk, 2)
                return
        raise AssertionError("ingest never became idle")

    def check(self, model):
        assert len(self.headers) == len(model.headers), (
            f"{len(self.headers)} descriptors, {len(model.headers)} expected"
        )
        for number, (got, want) in enumerate(zip(self.headers, model.headers)):
            assert got == want, f"descriptor {number}: {got} != {want}"
        assert len(self.samples) == len(model.samples), (
            f"{len(self.samples)} sample beats, {len(model.samples)} expected"
        )
        for number, (got, want) in enumerate(zip(self.samples, model.samples)):
            assert got == want, f"sample beat {number}: {got} != {want}"
        assert self.counters == model.counters, f"counters {self.counters} != {model.counters}"


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 2600, unit="ps").start())
    bench = Bench(dut, seed, **kwargs)
    await bench.reset()
    bench.start_monitors()
    await ClockCycles(dut.clk, 2)
    return bench


async def run(bench, beats):
    model = bench.model()
    for beat in beats:
        model.beat(beat)
    await bench.send(beats)
    await bench.drain()
    bench.check(model)
    return model


def full_sets(bench, beams, periods, index0=1000):
    beats = []
    block = bench.beats_per_block * 4
    for period in range(periods):
        for beam in beams:
            for trial in range(bench.trials):
                beats += block_beats(bench.beats_per_block, bench.rng, beam, trial, index0 + period * block)
    return beats


@cocotb.test()
async def test_clean_block_sets(dut):
    """Complete block sets of both beams pass unchanged, with set start and end marks"""
    bench = await start(dut, 11)
    model = await run(bench, full_sets(bench, [0, 1], 2))
    assert sum(h["start"] for h in model.headers) == 4
    assert sum(h["end"] for h in model.headers) == 4
    assert bench.fifo_peak <= 64, f"sample FIFO held {bench.fifo_peak} beats"


@cocotb.test()
async def test_short_blocks(dut):
    """Blocks cut by TLAST, by the next header and with no data beat at all are padded"""
    bench = await start(dut, 12)
    n = bench.beats_per_block
    beats = []
    beats += block_beats(n, bench.rng, 0, 0, 50, data_beats=n // 2)
    beats += block_beats(n, bench.rng, 0, 1, 50, data_beats=3, tlast=False)
    beats += block_beats(n, bench.rng, 0, 2, 50, data_beats=0)
    beats += block_beats(n, bench.rng, 0, 3, 50, data_beats=n - 1)
    beats += block_beats(n, bench.rng, 0, 4, 50, data_beats=1)
    model = await run(bench, beats)
    assert model.counters["short"] == 5


@cocotb.test()
async def test_long_and_stray_beats(dut):
    """Beats past a full block and stray runs are dropped and counted once a run"""
    bench = await start(dut, 13)
    n = bench.beats_per_block
    rng = bench.rng
    beats = []
    beats += [Beat(rng.getrandbits(64), 0) for _ in range(3)]
    beats += block_beats(n, rng, 1, 0, 7, tlast=False)
    beats += [Beat(rng.getrandbits(64), 0, True) for _ in range(4)]
    beats += block_beats(n, rng, 1, 1, 7, data_beats=n // 4)
    beats += [Beat(rng.getrandbits(64), 0) for _ in range(2)]
    beats += block_beats(n, rng, 1, 2, 7)
    model = await run(bench, beats)
    assert model.counters["long"] == 3


@cocotb.test()
async def test_out_of_range(dut):
    """Headers outside the active beams or trials discard their block and leave the set alone"""
    bench = await start(dut, 14)
    n = bench.beats_per_block
    rng = bench.rng
    beats = []
    beats += block_beats(n, rng, 0, 0, 9)
    beats += block_beats(n, rng, 2, 1, 9)
    beats += block_beats(n, rng, 0, 1, 9)
    beats += block_beats(n, rng, 0, bench.trials, 9, data_beats=5)
    beats += [Beat(rng.getrandbits(64), 0) for _ in range(3)]
    for trial in range(2, bench.trials):
        beats += block_beats(n, rng, 0, trial, 9)
    model = await run(bench, beats)
    assert model.counters["range"] == 2
    assert model.counters["order"] == 0
    assert model.counters["long"] == 0


@cocotb.test()
async def test_order_errors(dut):
    """Jumps, breaks, repeats, index changes and sets opened above trial 0"""
    bench = await start(dut, 15)
    n = bench.beats_per_block
    rng = bench.rng
    beats = []
    for trial in (0, 1, 3):
        beats += block_beats(n, rng, 0, trial, 100)
    for trial in (0, 1):
        beats += block_beats(n, rng, 1, trial, 100)
    beats += block_beats(n, rng, 1, 1, 100)
    beats += block_beats(n, rng, 1, 2, 200)
    beats += block_beats(n, rng, 0, 2, 300, first=True)
    beats += block_beats(n, rng, 0, bench.trials - 1, 300)
    beats += block_beats(n, rng, 1, bench.trials - 1, 400)
    model = await run(bench, beats)
    assert model.counters["order"] == 5
    assert sum(h["break"] for h in model.headers) >= 3


@cocotb.test()
async def test_bank_at_set_open(dut):
    """The bank of a set is sampled when it opens and kept for all its blocks"""
    bench = await start(dut, 16)
    n = bench.beats_per_block
    rng = bench.rng
    model = bench.model()
    for number, bank in enumerate((0, 1, 1, 0)):
        dut.regs_bank_next.value = bank
        beats = []
        for trial in range(bench.trials):
            beats += block_beats(n, rng, bank, trial, 1000 + number)
        for beat in beats:
            model.beat(beat, bank_next=bank)
        sender = cocotb.start_soon(bench.send(beats[: len(beats) // 2]))
        await sender
        dut.regs_bank_next.value = 1 - bank
        await bench.send(beats[len(beats) // 2 :])
        await bench.drain()
    bench.check(model)


@cocotb.test()
async def test_random_stream(dut):
    """Long random stream of clean and broken blocks, checked against the rules"""
    bench = await start(dut, 17, beams=2, trials=4)
    n = bench.beats_per_block
    rng = bench.rng
    beats = []
    beam, trial, index = 0, 0, 0
    for _ in range(40):
        choice = rng.random()
        if choice < 0.1:
            beam = rng.randrange(3)
        elif choice < 0.2:
            trial = rng.randrange(5)
        elif choice < 0.25:
            index += 1
        if choice > 0.9:
            beats += [Beat(rng.getrandbits(64), 0, rng.random() < 0.5) for _ in range(rng.randrange(1, 4))]
        count = rng.choice([None, None, None, 0, 1, n - 1, n // 3])
        beats += block_beats(n, rng, beam, trial, index, data_beats=count, tlast=rng.random() < 0.8)
        if count is None and rng.random() < 0.2:
            beats += [Beat(rng.getrandbits(64), 0) for _ in range(rng.randrange(1, 3))]
        trial += 1
        if trial >= bench.trials:
            trial = 0
            beam = (beam + 1) % 2
            index += 4 * n
    bench.valid_gap = 0.1
    bench.smp_stall = 0.1
    await run(bench, beats)


@cocotb.test()
async def test_disable(dut):
    """Disabling lets the block in progress finish, then holds tready low until enabled"""
    bench = await start(dut, 18)
    n = bench.beats_per_block
    rng = bench.rng
    model = bench.model()
    first = block_beats(n, rng, 0, 0, 5)
    second = block_beats(n, rng, 0, 1, 5, data_beats=n // 2, tlast=False)
    third = block_beats(n, rng, 0, 2, 5)
    for beat in first + second:
        model.beat(beat)
    await bench.send(first + second[:3])
    dut.regs_enable.value = 0
    await bench.send(second[3:])

    # The next header ends the block short and is taken into the holding register, and nothing
    # more is taken while disabled
    sender = cocotb.start_soon(bench.send(third))
    await ClockCycles(dut.clk, 4 * n)
    assert bench.sent == len(first) + len(second) + 1, "the header that ended the block was not taken"
    assert dut.s_axis_tready.value == 0, "tready high while disabled"
    assert dut.hold_valid.value == 1, "the header that ended the block is not held"
    await bench.drain()
    assert dut.ingest_idle.value == 1
    model.cut_short()
    await bench.flush()
    model.flush()
    dut.regs_enable.value = 1
    for beat in third:
        model.beat(beat)
    await sender
    await bench.drain()
    bench.check(model)


@cocotb.test()
async def test_held_header_checked_at_enable(dut):
    """A header held across a disable is checked against the active range in force when it is taken up"""
    bench = await start(dut, 26)
    n = bench.beats_per_block
    rng = bench.rng
    model = bench.model()
    first = block_beats(n, rng, 1, 0, 40, data_beats=n // 4, tlast=False)
    held = block_beats(n, rng, 1, 3, 40, data_beats=2)
    after = block_beats(n, rng, 0, 0, 80) + block_beats(n, rng, 0, 1, 80)
    for beat in first:
        model.beat(beat)
    await bench.send(first[:2])
    dut.regs_enable.value = 0
    await bench.send(first[2:])
    sender = cocotb.start_soon(bench.send(held + after))
    await bench.drain()
    assert dut.hold_valid.value == 1, "the header that ended the block is not held"

    # Fewer trials while idle, so the held header falls outside the range
    bench.trials = 3
    model.trials = 3
    dut.regs_active_trials.value = 3
    model.cut_short()
    await ClockCycles(dut.clk, 10)
    dut.regs_enable.value = 1
    for beat in held + after:
        model.beat(beat)
    await sender
    await bench.drain()
    bench.check(model)
    assert model.counters["range"] == 1


@cocotb.test()
async def test_reset_mid_block(dut):
    """A reset in the middle of a block drops it, and the first beat after reset is a header"""
    bench = await start(dut, 19)
    n = bench.beats_per_block
    rng = bench.rng
    sender = cocotb.start_soon(bench.send(block_beats(n, rng, 0, 0, 3)))
    await ClockCycles(dut.clk, n // 2)
    sender.cancel()
    await bench.reset(cycles=4)
    bench.headers.clear()
    bench.samples.clear()
    bench.counters = {name: 0 for name in COUNTERS}
    await run(bench, full_sets(bench, [1], 1, index0=77))


@cocotb.test()
async def test_header_fifo_full(dut):
    """Headers wait in front of a full header FIFO, and none is lost when it drains"""
    bench = await start(dut, 20)
    n = bench.beats_per_block
    rng = bench.rng
    bench.hdr_stall = 1.0
    beats = []
    for trial in range(bench.trials):
        beats += block_beats(n, rng, 1, trial, 4321, data_beats=1)
    model = bench.model()
    for beat in beats:
        model.beat(beat)
    sender = cocotb.start_soon(bench.send(beats))
    await ClockCycles(dut.clk, 8 * n)
    assert int(dut.hdr_count.value) == 4, f"header FIFO holds {int(dut.hdr_count.value)}"
    assert bench.sent == 8, f"{bench.sent} beats taken with the header FIFO full"
    bench.hdr_stall = 0.3
    await sender
    await bench.drain()
    bench.check(model)


@cocotb.test()
async def test_enable_again_before_flush(dut):
    """A block set stays open across a disable that ends before the flush"""
    bench = await start(dut, 25)
    n = bench.beats_per_block
    rng = bench.rng
    model = bench.model()
    before = block_beats(n, rng, 0, 0, 31) + block_beats(n, rng, 0, 1, 31)
    after = []
    for trial in range(2, bench.trials):
        after += block_beats(n, rng, 0, trial, 31)
    for beat in before + after:
        model.beat(beat)
    await bench.send(before)
    dut.regs_enable.value = 0
    await bench.drain()
    await ClockCycles(dut.clk, 20)
    dut.regs_enable.value = 1
    await bench.send(after)
    await bench.drain()
    bench.check(model)
    assert model.counters["order"] == 0
