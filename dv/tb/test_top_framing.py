"""Framing and block-set order at the top level: short, long and stray blocks, range and order errors."""

import cocotb

from mfb_bench import Bench
from mfb_driver import RESP_OKAY, STATUS_IDLE
from mfb_stimulus import Block, Pulse, Traffic, noise_block, quantize

BEAMS = 2
TRIALS = 8


async def framing_bench(dut, seed):
    bench = Bench(dut, seed=seed)
    await bench.start(beams=BEAMS, trials=TRIALS)
    traffic = Traffic(bench.build, seed, beams=BEAMS, trials=TRIALS)
    await bench.enable()
    return bench, traffic


def pulses_on(traffic, period, beam, trial=3):
    if period == 0:
        return []
    return [Pulse(beam, trial, traffic.period_index(period), 90.25 + 8 * period, 1, 0, 0, 28.0)]


def clean_sets(traffic, periods):
    blocks = []
    for period in periods:
        for beam in range(BEAMS):
            blocks += traffic.block_set(period, beam, pulses_on(traffic, period, beam))
    return blocks


async def finish_and_expect(bench, expected):
    counters = await bench.finish()
    for name, value in expected.items():
        assert counters[name] == value, f"{name} is {counters[name]}, expected {value}"
    return counters


@cocotb.test()
async def test_short_block_by_tlast(dut):
    """A block ended early by tlast is padded, counted, and its series' next block is a gap."""
    bench, traffic = await framing_bench(dut, 101)
    blocks = clean_sets(traffic, [0, 1])
    blocks += traffic.block_set(2, 0, pulses_on(traffic, 2, 0))
    blocks[-5].data_beats = 40
    blocks += traffic.block_set(2, 1) + clean_sets(traffic, [3])
    await bench.run(blocks)
    await finish_and_expect(bench, {"CNT_SHORT": 1, "CNT_GAP": 1, "CNT_LONG": 0, "CNT_ORDER": 0})


@cocotb.test()
async def test_short_block_by_header(dut):
    """A block cut by the next header, with a lost tlast, ends short and the next block is processed normally."""
    bench, traffic = await framing_bench(dut, 102)
    blocks = clean_sets(traffic, [0, 1])
    second = traffic.block_set(2, 0, pulses_on(traffic, 2, 0))
    second[2].data_beats = 25
    second[2].tlast = False
    blocks += second + traffic.block_set(2, 1) + clean_sets(traffic, [3])
    await bench.run(blocks)
    await finish_and_expect(bench, {"CNT_SHORT": 1, "CNT_GAP": 1, "CNT_LONG": 0, "CNT_ORDER": 0})


@cocotb.test()
async def test_lost_tlast(dut):
    """A full block without tlast is complete, and the next header starts the next block."""
    bench, traffic = await framing_bench(dut, 103)
    blocks = clean_sets(traffic, [0, 1])
    second = traffic.block_set(2, 1, pulses_on(traffic, 2, 1))
    second[4].tlast = False
    blocks += traffic.block_set(2, 0) + second + clean_sets(traffic, [3])
    await bench.run(blocks)
    await finish_and_expect(bench, {"CNT_SHORT": 0, "CNT_GAP": 0, "CNT_LONG": 0, "CNT_ORDER": 0})


@cocotb.test()
async def test_long_block_and_stray_beats(dut):
    """Extra data beats are discarded and counted once a block, and the following block is processed."""
    bench, traffic = await framing_bench(dut, 104)
    blocks = clean_sets(traffic, [0, 1])
    second = traffic.block_set(2, 0, pulses_on(traffic, 2, 0))
    second[3].extra_beats = 7
    second[6].extra_beats = 1
    blocks += second + traffic.block_set(2, 1) + clean_sets(traffic, [3])
    await bench.run(blocks)
    await finish_and_expect(bench, {"CNT_LONG": 2, "CNT_SHORT": 0, "CNT_GAP": 0, "CNT_ORDER": 0})


@cocotb.test()
async def test_flush_during_range_discard(dut):
    """A flush in the middle of an out-of-range block's data beats, whose rest still goes uncounted after it."""
    bench, traffic = await framing_bench(dut, 105)
    env = bench.env
    await bench.run(clean_sets(traffic, [0, 1]))

    # An out-of-range trial with its data beats, then a clean block period, held back part way into the data
    outside = Block(0, TRIALS + 1, traffic.period_index(2), quantize(noise_block(traffic.rng, bench.build.block, 24.0)))
    beats = outside.beats(bench.rng)
    after = clean_sets(traffic, [2])
    for block in after:
        beats += block.beats(bench.rng)
    start = len(env.stream_monitor.accepted)
    env.send_beats(beats)
    await env.wait_until(lambda: len(env.stream_monitor.accepted) >= start + 12, 20000, "the discarded data beats")
    env.pauses.set_probability(env.source, 1.0)
    await env.wait_cycles(8)
    taken = len(env.stream_monitor.accepted) - start
    assert taken < len(beats) // 2, f"{taken} beats went in before the stream paused"

    for tdata, tuser, tlast in beats[:taken]:
        bench.model.push_beat(tdata, tuser, bool(tlast))
    await bench.driver.disable_and_wait_idle(limit=60000)
    bench.model.flush()
    await bench.enable()
    env.pauses.set_probability(env.source, env.stream_pause)
    for tdata, tuser, tlast in beats[taken:]:
        bench.model.push_beat(tdata, tuser, bool(tlast))
    await bench.drain_while_streaming()
    await finish_and_expect(bench, {"CNT_RANGE": 1, "CNT_LONG": 0, "CNT_SHORT": 0, "CNT_GAP": 0, "CNT_ORDER": 0})


class StallWatch:
    """Counts the clocks in which the stream offers a beat that the block does not take."""

    def __init__(self, env):
        self.dut = env.dut
        self.offered = 0
        env.ticker.add(self.step)

    def step(self, cycle, in_reset):
        if not in_reset and int(self.dut.s_axis_tvalid.value) and not int(self.dut.s_axis_tready.value):
            self.offered += 1


async def disable_inside_discard(bench, beats, cut, hold_cycles=400):
    """Send beats with no source pause, clear enable once cut of them are in, and enable again after idle.

    Returns the number of beats the block took before it stopped, which must fall inside the discard.
    """
    env = bench.env
    driver = bench.driver
    monitor = env.stream_monitor
    watch = StallWatch(env)
    env.pauses.set_probability(env.source, 0.0)
    start = len(monitor.accepted)
    env.send_beats(beats)
    await env.wait_until(lambda: len(monitor.accepted) >= start + cut, 20000, "the beats before the disable")

    # tready follows the enable one clock late, so one more beat may go in with the write response
    await driver.write("CTRL", 0, expect=RESP_OKAY)
    response_cycle = env.cycle
    for _ in range(60000 // 64):
        await env.wait_cycles(64)
        await driver.drain_ring()
        if await driver.read_value("STATUS") & STATUS_IDLE:
            break
    else:
        raise AssertionError("STATUS.idle did not rise after the disable")
    await driver.drain_ring()
    stalled_before = watch.offered
    await env.wait_cycles(hold_cycles)
    late = [cycle for cycle in monitor.accepted[start:] if cycle > response_cycle + 1]
    assert not late, f"{len(late)} beats taken while disabled, the first at cycle {late[0]} " \
                     f"(write response at cycle {response_cycle})"
    assert watch.offered - stalled_before >= hold_cycles - 1, \
        f"the stream offered a beat in only {watch.offered - stalled_before} of {hold_cycles} disabled clocks"
    taken = len(monitor.accepted) - start
    env.log.info("disabled after %d of %d beats, write response at cycle %d, %d clocks offered and refused",
                 taken, len(beats), response_cycle, watch.offered)

    # The model sees what went in, drains and flushes as the block did, and takes the rest after the enable
    for tdata, tuser, tlast in beats[:taken]:
        bench.model.push_beat(tdata, tuser, bool(tlast))
    bench.model.flush()
    await bench.enable()
    env.pauses.set_probability(env.source, env.stream_pause)
    for tdata, tuser, tlast in beats[taken:]:
        bench.model.push_beat(tdata, tuser, bool(tlast))
    await bench.drain_while_streaming()
    return taken


@cocotb.test()
async def test_disable_during_range_discard(dut):
    """An out-of-range block whose data beats straddle a clear of enable stalls, then is discarded once."""
    bench = Bench(dut, seed=106, axil_pause=0.0)
    await bench.start(beams=BEAMS, trials=TRIALS)
    traffic = Traffic(bench.build, 106, beams=BEAMS, trials=TRIALS)
    await bench.enable()
    await bench.run(clean_sets(traffic, [0, 1]))
    await bench.env.wait_stream_drained()

    # out-of-range trial and its data beats, then an in-range period with pulses
    outside = Block(1, TRIALS + 2, traffic.period_index(2), quantize(noise_block(traffic.rng, bench.build.block, 24.0)))
    beats = outside.beats(bench.rng)
    data_beats = len(beats) - 1
    for block in clean_sets(traffic, [2, 3]):
        beats += block.beats(bench.rng)
    taken = await disable_inside_discard(bench, beats, 1 + data_beats // 4)
    assert 1 < taken < 1 + data_beats, f"the block stopped after {taken} beats, outside the discarded data beats"
    counters = await finish_and_expect(bench, {"CNT_RANGE": 1, "CNT_LONG": 0, "CNT_SHORT": 0, "CNT_GAP": 0,
                                               "CNT_ORDER": 0})
    assert counters["CNT_CAND"] > 0, "the in-range blocks after the discard produced no candidate"


@cocotb.test()
async def test_disable_during_long_discard(dut):
    """Data beats past a block's end that straddle a clear of enable stall, then are discarded and counted once."""
    bench = Bench(dut, seed=107, axil_pause=0.0)
    await bench.start(beams=BEAMS, trials=TRIALS)
    traffic = Traffic(bench.build, 107, beams=BEAMS, trials=TRIALS)
    await bench.enable()
    await bench.run(clean_sets(traffic, [0, 1]))
    await bench.env.wait_stream_drained()

    # the last trial of a set runs long, and the next beam's set follows
    blocks = traffic.block_set(2, 0, pulses_on(traffic, 2, 0))
    extra = 40
    blocks[-1].extra_beats = extra
    beats = []
    for block in blocks:
        beats += block.beats(bench.rng)
    end_of_block = len(beats) - extra
    for block in traffic.block_set(2, 1, pulses_on(traffic, 2, 1)) + clean_sets(traffic, [3]):
        beats += block.beats(bench.rng)
    taken = await disable_inside_discard(bench, beats, end_of_block + 6)
    assert end_of_block < taken < end_of_block + extra, \
        f"the block stopped after {taken} beats, outside the {extra} beats past the block's end at {end_of_block}"
    await finish_and_expect(bench, {"CNT_LONG": 1, "CNT_RANGE": 0, "CNT_SHORT": 0, "CNT_GAP": 0, "CNT_ORDER": 0})
