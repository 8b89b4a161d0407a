"""Block-set order at the top level: out-of-range headers, missing trials and order breaks."""

import cocotb

from mfb_bench import Bench
from mfb_model import decode_header
from mfb_stimulus import Traffic
from test_top_framing import TRIALS, clean_sets, finish_and_expect, framing_bench, pulses_on


@cocotb.test()
async def test_out_of_range_header(dut):
    """Headers naming an inactive beam or trial are discarded with their data and leave the set open."""
    seed = 105
    bench = Bench(dut, seed=seed)
    await bench.start(beams=1, trials=TRIALS)
    build = bench.build
    traffic = Traffic(build, seed, beams=1, trials=TRIALS)
    await bench.enable()
    outside = Traffic(build, seed + 1, beams=build.beams, trials=build.trials)
    blocks = traffic.block_set(0, 0) + traffic.block_set(1, 0, pulses_on(traffic, 1, 0))
    middle = traffic.block_set(2, 0, pulses_on(traffic, 2, 0))
    stray_trial = outside.block_set(2, 0, trials=TRIALS + 2, first=False)[-1]
    stray_beam = outside.block_set(2, 1, trials=1, first=False)[0]
    between = outside.block_set(2, 1, trials=1, first=False)[0]
    blocks += middle[:4] + [stray_trial] + middle[4:6] + [stray_beam] + middle[6:] + [between]
    blocks += traffic.block_set(3, 0, pulses_on(traffic, 3, 0))
    await bench.run(blocks)
    await finish_and_expect(bench, {"CNT_RANGE": 3, "CNT_ORDER": 0, "CNT_MISSING": 0, "CNT_LONG": 0,
                                    "CNT_GAP": 0})


@cocotb.test()
async def test_missing_trial(dut):
    """A set that jumps over a trial stays open and counts the missing one."""
    bench, traffic = await framing_bench(dut, 106)
    blocks = clean_sets(traffic, [0, 1])
    second = traffic.block_set(2, 0, pulses_on(traffic, 2, 0, trial=6))
    del second[5]
    blocks += second + traffic.block_set(2, 1) + clean_sets(traffic, [3])
    await bench.run(blocks)
    await finish_and_expect(bench, {"CNT_MISSING": 1, "CNT_ORDER": 0, "CNT_GAP": 1})


@cocotb.test()
async def test_order_break(dut):
    """A new beam at trial 2 before the last trial closes the open set with one order error, flagged break."""
    bench, traffic = await framing_bench(dut, 107)
    blocks = clean_sets(traffic, [0, 1])
    cut = traffic.block_set(2, 0, pulses_on(traffic, 2, 0))[:5]
    late = traffic.block_set(2, 1, pulses_on(traffic, 2, 1, trial=5))[2:]
    blocks += cut + late + clean_sets(traffic, [3])
    await bench.run(blocks)
    await finish_and_expect(bench, {"CNT_ORDER": 1, "CNT_MISSING": 3 + 2})
    breaks = [records for records in bench.driver.lists if decode_header(records[0])["brk"]]
    assert breaks, "no list carries the break flag"
