"""Framing and block-set order at the top level: short, long and stray blocks, range and order errors."""

import cocotb

from mfb_bench import Bench
from mfb_stimulus import Pulse, Traffic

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
