"""Trigger intake and window sweep of mfb_vrb_trig, against the window arithmetic of the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from vrb_windows import MASK64, Window, build_of, channel_ends, reference_time, windows

WATCHDOG_CYCLES = 200000
RATIO_ONE = 0x100


def word1_of(rng, beam, level=None, trial=None):
    """Word 1 of a trigger with random bits outside its fields"""
    word = rng.getrandbits(64)
    word &= ~((0xF << 0) | (0x7 << 24) | (0x3FF << 40) | (0x7 << 50))
    level = rng.randrange(8) if level is None else level
    trial = rng.randrange(1024) if trial is None else trial
    return word | rng.getrandbits(4) | level << 24 | trial << 40 | beam << 50


class TrigBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = build_of(len(dut.trig_win_channel))
        self.ready_chance = 1.0
        self.valid_chance = 1.0
        self.items = []
        self.events = {"queued": 0, "drop": 0}
        self.delays = [0] * self.build.channels
        self.regs = {"ratio": RATIO_ONE, "offset": 0, "pre": 0, "post": 0}
        self.enable = 1
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.s_axis_trig_tvalid.value = 0
        dut.s_axis_trig_tdata.value = 0
        dut.s_axis_trig_tlast.value = 0
        dut.rd_win_ready.value = 0
        dut.regs_delay_we.value = 0
        dut.regs_delay_re.value = 0
        dut.regs_delay_addr.value = 0
        dut.regs_delay_wdata.value = 0
        self.apply_regs()
        await self.reset()
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.reader())

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        await ReadOnly()
        assert not dut.s_axis_trig_tready.value, "tready high in reset"
        assert not dut.trig_win_valid.value, "window valid in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def apply_regs(self):
        dut = self.dut
        dut.regs_enable.value = self.enable
        dut.regs_ratio.value = self.regs["ratio"]
        dut.regs_offset.value = self.regs["offset"] & MASK64
        dut.regs_pre.value = self.regs["pre"]
        dut.regs_post.value = self.regs["post"]

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "cycle watchdog"
            if not dut.rst_n.value:
                continue
            self.events["queued"] += int(dut.trig_cnt_queued.value)
            self.events["drop"] += int(dut.trig_cnt_drop.value)
            if dut.trig_win_valid.value and dut.rd_win_ready.value:
                if dut.trig_win_start.value:
                    self.items.append(("start", int(dut.trig_win_words.value), int(dut.trig_win_ref.value),
                                       int(dut.trig_win_beam.value), self.cycle))
                else:
                    self.items.append(("channel", Window(int(dut.trig_win_channel.value),
                                                         int(dut.trig_win_frame.value),
                                                         int(dut.trig_win_frames.value),
                                                         bool(dut.trig_win_cut.value),
                                                         bool(dut.trig_win_last.value)),
                                       int(dut.trig_win_beam.value), self.cycle))

    async def reader(self):
        dut = self.dut
        while True:
            dut.rd_win_ready.value = int(self.rng.random() < self.ready_chance)
            await RisingEdge(dut.clk)

    async def send_beats(self, beats):
        """Beats of (data, last), with random gaps on tvalid"""
        dut = self.dut
        for data, last in beats:
            while self.rng.random() >= self.valid_chance:
                await RisingEdge(dut.clk)
            dut.s_axis_trig_tvalid.value = 1
            dut.s_axis_trig_tdata.value = data
            dut.s_axis_trig_tlast.value = int(last)
            await RisingEdge(dut.clk)
            while not dut.s_axis_trig_tready.value:
                await RisingEdge(dut.clk)
            dut.s_axis_trig_tvalid.value = 0

    async def write_delays(self, delays):
        dut = self.dut
        for channel, delay in enumerate(delays):
            dut.regs_delay_we.value = 1
            dut.regs_delay_addr.value = channel
            dut.regs_delay_wdata.value = delay & 0xFFFFFF
            await RisingEdge(dut.clk)
        dut.regs_delay_we.value = 0
        self.delays = list(delays)

    async def read_delay(self, channel):
        dut = self.dut
        dut.regs_delay_re.value = 1
        dut.regs_delay_addr.value = channel
        await RisingEdge(dut.clk)
        dut.regs_delay_re.value = 0
        await ReadOnly()
        value = int(dut.trig_delay_rdata.value)
        await RisingEdge(dut.clk)
        return value

    async def wait_idle(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        while dut.trig_busy.value:
            await RisingEdge(dut.clk)

    def expected(self, triggers):
        """Items of the queued triggers under the current registers"""
        out = []
        for word0, word1 in triggers:
            t, wins = windows(self.build, word0, word1, self.regs["ratio"], self.regs["offset"],
                              self.regs["pre"], self.regs["post"], self.delays)
            beam = (word1 >> 50) & 0x7
            out.append(("start", word1 << 64 | word0, t, beam))
            out.extend(("channel", window, beam) for window in wins)
        return out

    def check_items(self, expected, label):
        seen = [item[:-1] for item in self.items]
        assert len(seen) == len(expected), f"{label}: {len(seen)} items, expected {len(expected)}"
        for number, (got, want) in enumerate(zip(seen, expected)):
            assert got == want, f"{label}: item {number} is {got}, expected {want}"
        self.items.clear()


def random_delays(rng, build, extremes=False):
    if extremes:
        return [rng.choice((-(1 << 23), (1 << 23) - 1, 0, -1, 1)) for _ in range(build.channels)]
    return [rng.randrange(-(1 << 23), 1 << 23) for _ in range(build.channels)]


def random_regs(rng):
    return {
        "ratio": rng.choice((rng.randrange(1 << 24), RATIO_ONE, 0, (1 << 24) - 1, rng.randrange(0x80, 0x1000))),
        "offset": rng.choice((rng.getrandbits(64), 0, -rng.randrange(1 << 40), rng.randrange(1 << 20))),
        "pre": rng.choice((rng.getrandbits(32), 0, (1 << 32) - 1, rng.randrange(256))),
        "post": rng.choice((rng.getrandbits(32), 0, (1 << 32) - 1, rng.randrange(256))),
    }


def random_word0(rng):
    return rng.choice((rng.getrandbits(64), rng.getrandbits(20), 0, MASK64, MASK64 - rng.randrange(1 << 16)))


@cocotb.test()
async def test_specification_example(dut):
    """The worked example of the Windows section gives frames 124 to 126 in every channel."""
    bench = TrigBench(dut, 1)
    await bench.start()
    bench.regs.update(ratio=0x200, offset=0, pre=8, post=8)
    bench.apply_regs()
    await bench.write_delays([0] * bench.build.channels)
    word0, word1 = 1000, 8 | 3 << 24
    await bench.send_beats([(word0, False), (word1, True)])
    await bench.wait_idle()

    assert reference_time(word0, word1, 0x200, 0) == 2001
    starts = [item for item in bench.items if item[0] == "start"]
    assert len(starts) == 1 and starts[0][2] == 2001, f"start items {starts}"
    frames = {(item[1].frame, item[1].frames) for item in bench.items if item[0] == "channel"}
    if bench.build.samples == 16:
        assert frames == {(124, 3)}, f"windows {frames}"
    bench.check_items(bench.expected([(word0, word1)]), "example")


@cocotb.test()
async def test_random_windows(dut):
    """Random triggers and registers, with backpressure on the reader and gaps on the stream."""
    bench = TrigBench(dut, 2)
    await bench.start()
    rng = bench.rng
    rounds = 12 if bench.build.channels == 16 else 3
    sent = 0
    for round_number in range(rounds):
        bench.regs = random_regs(rng)
        bench.apply_regs()
        await bench.write_delays(random_delays(rng, bench.build, extremes=round_number % 4 == 3))
        channel = rng.randrange(bench.build.channels)
        assert await bench.read_delay(channel) == bench.delays[channel] & 0xFFFFFF, f"delay {channel}"
        bench.ready_chance = rng.choice((1.0, 0.7, 0.3))
        bench.valid_chance = rng.choice((1.0, 0.5))
        count = rng.randint(1, 2 * bench.build.depth + 2) if bench.build.channels == 16 else rng.randint(1, 4)
        triggers = [(random_word0(rng), word1_of(rng, rng.randrange(bench.build.beams))) for _ in range(count)]
        beats = [beat for word0, word1 in triggers for beat in ((word0, False), (word1, True))]
        await bench.send_beats(beats)
        await bench.wait_idle()
        bench.check_items(bench.expected(triggers), f"round {round_number}")
        sent += count
    await ClockCycles(dut.clk, 2)
    assert bench.events == {"queued": sent, "drop": 0}, f"events {bench.events} for {sent} triggers"


@cocotb.test()
async def test_delay_table_port(dut):
    """Table words written through the register port read back a clock later, sign bits and all."""
    bench = TrigBench(dut, 3)
    await bench.start()
    delays = random_delays(bench.rng, bench.build)
    await bench.write_delays(delays)
    for channel in bench.rng.sample(range(bench.build.channels), min(16, bench.build.channels)):
        value = await bench.read_delay(channel)
        assert value == delays[channel] & 0xFFFFFF, f"channel {channel}: {value:#x}"


@cocotb.test()
async def test_clamps_and_cut(dut):
    """Windows that reach below sample 0 or past 2^64 - 1 are clamped, and long ones are cut."""
    bench = TrigBench(dut, 4)
    await bench.start()
    build = bench.build
    await bench.write_delays([(-(1 << 23)) if c % 2 else ((1 << 23) - 1) for c in range(build.channels)])
    cases = [
        ({"ratio": RATIO_ONE, "offset": 0, "pre": 100, "post": 0}, 0, 0, "low"),
        ({"ratio": RATIO_ONE, "offset": -(1 << 10), "pre": 0, "post": (1 << 32) - 1}, 0, 1023, "high"),
        ({"ratio": RATIO_ONE, "offset": -(1 << 30), "pre": 0, "post": 1 << 31}, 3, 1, "high"),
        ({"ratio": 0, "offset": -40, "pre": 0, "post": 100}, 0, 0, "high"),
        ({"ratio": (1 << 24) - 1, "offset": 0, "pre": 0, "post": 0}, MASK64, 1023, None),
        ({"ratio": 0, "offset": 5, "pre": 0, "post": build.samples * build.maxp - 1}, 12345, 0, None),
        ({"ratio": 0, "offset": 5, "pre": 0, "post": build.samples * build.maxp}, 12345, 0, None),
        ({"ratio": RATIO_ONE, "offset": 0, "pre": (1 << 32) - 1, "post": (1 << 32) - 1}, 1 << 40, 512, "cut"),
    ]
    for number, (regs, word0, trial, reach) in enumerate(cases):
        bench.regs = regs
        bench.apply_regs()
        triggers = [(word0, word1_of(bench.rng, 0, level=7, trial=trial)),
                    (word0, word1_of(bench.rng, build.beams - 1, level=0, trial=trial))]
        await bench.send_beats([beat for w0, w1 in triggers for beat in ((w0, False), (w1, True))])
        await bench.wait_idle()
        wins = [item[1] for item in bench.items if item[0] == "channel"]
        bench.check_items(bench.expected(triggers), f"case {number}")

        # Each case must reach the end it was written for
        ends = [end for w0, w1 in triggers
                for end in channel_ends(build, w0, w1, regs["ratio"], regs["offset"], regs["pre"],
                                        regs["post"], bench.delays)[1]]
        if reach == "low":
            assert any(first < 0 for first, _ in ends), f"case {number} never clamps at zero"
        if reach == "high":
            assert any(last > MASK64 for _, last in ends), f"case {number} never clamps at the top"
        if reach == "cut":
            assert all(w.cut and w.frames == build.maxp for w in wins), "long windows not cut"


@cocotb.test()
async def test_framing_drops(dut):
    """Misplaced tlast, a disabled block and beams outside the build drop triggers with a count."""
    bench = TrigBench(dut, 5)
    await bench.start()
    rng = bench.rng
    build = bench.build
    await bench.write_delays(random_delays(rng, build))
    bench.valid_chance = 0.6
    queued = []
    drops = 0
    beats = []

    def trigger(beam=None):
        word0 = rng.getrandbits(64)
        word1 = word1_of(rng, rng.randrange(build.beams) if beam is None else beam)
        return word0, word1

    for _ in range(40):
        kind = rng.randrange(5)
        word0, word1 = trigger()
        if kind == 0:
            beats += [(word0, False), (word1, True)]
            queued.append((word0, word1))
        elif kind == 1:
            # tlast where word 0 is due: dropped alone
            beats += [(word1, True)]
            drops += 1
        elif kind == 2:
            # word 0 then a beat without tlast: the pair goes
            beats += [(word0, False), (word1, False)]
            drops += 1
        elif kind == 3:
            # word 0, a pair break, then a lone tlast
            beats += [(word0, False), (rng.getrandbits(64), False), (word1, True)]
            drops += 2
        elif build.beams < 8:
            beam = rng.randrange(build.beams, 8)
            word0, word1 = trigger(beam)
            beats += [(word0, False), (word1, True)]
            drops += 1
    await bench.send_beats(beats)
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)
    assert bench.events["queued"] == len(queued), f"queued {bench.events['queued']}, expected {len(queued)}"
    assert bench.events["drop"] == drops, f"dropped {bench.events['drop']}, expected {drops}"
    bench.check_items(bench.expected(queued), "framing")

    # Disabled: the second word decides
    bench.events = {"queued": 0, "drop": 0}
    word0, word1 = trigger()
    dut.s_axis_trig_tvalid.value = 1
    dut.s_axis_trig_tdata.value = word0
    dut.s_axis_trig_tlast.value = 0
    await RisingEdge(dut.clk)
    while not dut.s_axis_trig_tready.value:
        await RisingEdge(dut.clk)
    dut.s_axis_trig_tdata.value = word1
    dut.s_axis_trig_tlast.value = 1
    bench.enable = 0
    bench.apply_regs()
    await RisingEdge(dut.clk)
    while not dut.s_axis_trig_tready.value:
        await RisingEdge(dut.clk)
    dut.s_axis_trig_tvalid.value = 0
    bench.enable = 1
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)
    assert bench.events == {"queued": 0, "drop": 1}, f"disabled trigger: {bench.events}"
    assert not bench.items, "a dropped trigger was swept"

    # Word 0 while disabled, word 1 once enabled again: queued
    bench.enable = 0
    bench.apply_regs()
    dut.s_axis_trig_tvalid.value = 1
    dut.s_axis_trig_tdata.value = word0
    dut.s_axis_trig_tlast.value = 0
    await RisingEdge(dut.clk)
    dut.s_axis_trig_tvalid.value = 0
    bench.enable = 1
    bench.apply_regs()
    await bench.send_beats([(word1, True)])
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)
    assert bench.events == {"queued": 1, "drop": 1}, f"enabled on word 1: {bench.events}"
    bench.check_items(bench.expected([(word0, word1)]), "enabled on word 1")


@cocotb.test()
async def test_queue_full(dut):
    """A stalled reader fills the queue, tready falls while it is full, and nothing is lost."""
    bench = TrigBench(dut, 6)
    await bench.start()
    rng = bench.rng
    build = bench.build
    await bench.write_delays(random_delays(rng, build))
    bench.regs = random_regs(rng)
    bench.apply_regs()
    bench.ready_chance = 0.0
    triggers = [(rng.getrandbits(64), word1_of(rng, rng.randrange(build.beams))) for _ in range(build.depth + 8)]
    sender = cocotb.start_soon(bench.send_beats([b for w0, w1 in triggers for b in ((w0, False), (w1, True))]))

    # tready is low exactly while the queue is full
    low_seen = False
    for _ in range(400):
        await RisingEdge(dut.clk)
        await ReadOnly()
        full = int(dut.queue_count.value) == build.depth
        assert bool(dut.s_axis_trig_tready.value) != full, "tready against a full queue"
        low_seen |= full
    assert low_seen, "the queue never filled with the reader stalled"
    await RisingEdge(dut.clk)
    assert not sender.done(), "every trigger was taken with the reader stalled"
    dut._log.info("triggers taken with the reader stalled: %d", bench.events["queued"])
    assert bench.events["queued"] >= build.depth
    bench.ready_chance = 0.5
    await sender
    await bench.wait_idle()
    bench.check_items(bench.expected(triggers), "queue full")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-sweep abandons everything, and a trigger in the first clock after reset is queued."""
    bench = TrigBench(dut, 7)
    await bench.start()
    rng = bench.rng
    build = bench.build
    await bench.write_delays(random_delays(rng, build))
    bench.regs = random_regs(rng)
    bench.apply_regs()
    bench.ready_chance = 0.5
    triggers = [(rng.getrandbits(64), word1_of(rng, rng.randrange(build.beams))) for _ in range(6)]
    sender = cocotb.start_soon(bench.send_beats([b for w0, w1 in triggers for b in ((w0, False), (w1, True))]))
    await ClockCycles(dut.clk, 30)
    sender.cancel()
    dut.s_axis_trig_tvalid.value = 0
    await bench.reset()
    bench.items.clear()
    bench.events = {"queued": 0, "drop": 0}

    # Offer a trigger from the first clock after reset and hold it until taken
    word0, word1 = rng.getrandbits(64), word1_of(rng, 0)
    dut.s_axis_trig_tvalid.value = 1
    dut.s_axis_trig_tdata.value = word0
    dut.s_axis_trig_tlast.value = 0
    await RisingEdge(dut.clk)
    first_ready = None
    for cycle in range(4):
        if dut.s_axis_trig_tready.value:
            first_ready = cycle
            break
        await RisingEdge(dut.clk)
    assert first_ready is not None, "tready did not rise after reset"
    dut.s_axis_trig_tdata.value = word1
    dut.s_axis_trig_tlast.value = 1
    await RisingEdge(dut.clk)
    dut.s_axis_trig_tvalid.value = 0
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)
    assert bench.events == {"queued": 1, "drop": 0}, f"after reset: {bench.events}"
    bench.check_items(bench.expected([(word0, word1)]), "after reset")


@cocotb.test()
async def test_channel_rate(dut):
    """With a free reader the sweep gives one window a clock, across dumps as well."""
    bench = TrigBench(dut, 8)
    await bench.start()
    rng = bench.rng
    build = bench.build
    await bench.write_delays(random_delays(rng, build))
    bench.regs = random_regs(rng)
    bench.apply_regs()
    count = 6 if build.channels == 16 else 3
    triggers = [(rng.getrandbits(64), word1_of(rng, rng.randrange(build.beams))) for _ in range(count)]
    await bench.send_beats([b for w0, w1 in triggers for b in ((w0, False), (w1, True))])
    await bench.wait_idle()
    cycles = [item[-1] for item in bench.items]
    span = cycles[-1] - cycles[0] + 1
    # The first trigger needs its reference time, later ones are worked out during the sweep
    first_start = next(index for index, item in enumerate(bench.items) if item[0] == "start")
    steady = cycles[first_start:]
    gaps = sum(1 for a, b in zip(steady, steady[1:]) if b != a + 1)
    dut._log.info("window items: %d in %d clocks, %d gaps after the first start item",
                  len(cycles), span, gaps)
    assert gaps == 0, f"{gaps} gaps in the window stream with a free reader"
    bench.check_items(bench.expected(triggers), "rate")


def framing(beats, beams):
    """Queued triggers and the drop count of the Triggers section, for beats of (data, last, enable)"""
    queued = []
    drops = 0
    word0 = None
    for data, last, enable in beats:
        if word0 is None:
            if last:
                drops += 1
            else:
                word0 = data
        else:
            if last and enable and (data >> 50) & 0x7 < beams:
                queued.append((word0, data))
            else:
                drops += 1
            word0 = None
    return queued, drops


@cocotb.test()
async def test_random_framing(dut):
    """Random beats with misplaced tlast, foreign beams and the enable switched between beats."""
    bench = TrigBench(dut, 9)
    await bench.start()
    rng = bench.rng
    build = bench.build
    await bench.write_delays(random_delays(rng, build))
    bench.regs = random_regs(rng)
    bench.apply_regs()
    bench.ready_chance = 0.6
    bench.valid_chance = 0.7
    beats = []
    for _ in range(60 if build.channels == 16 else 40):
        last = rng.random() < 0.5
        data = word1_of(rng, rng.randrange(8)) if last else rng.getrandbits(64)
        bench.enable = int(rng.random() < 0.8)
        bench.apply_regs()
        beats.append((data, last, bench.enable))
        await bench.send_beats([(data, last)])
    bench.enable = 1
    bench.apply_regs()
    await bench.wait_idle()
    await ClockCycles(dut.clk, 2)
    queued, drops = framing(beats, build.beams)
    assert queued and drops, "the draw gave no queued or no dropped trigger"
    assert bench.events == {"queued": len(queued), "drop": drops}, \
        f"events {bench.events}, expected {len(queued)} queued and {drops} dropped"
    bench.check_items(bench.expected(queued), "random framing")
