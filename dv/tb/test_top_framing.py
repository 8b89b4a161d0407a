"""Framing and block-set order at the top level: short, long and stray blocks, range and order errors."""

import cocotb

from mfb_bench import Bench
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
