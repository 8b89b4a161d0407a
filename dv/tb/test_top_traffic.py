"""Top-level traffic tests on the small build, compared record for record with the model."""

import cocotb

from mfb_bench import Bench
from mfb_model import decode_header
from mfb_stimulus import Pulse, Traffic, directed_pulses


async def run_pulses(dut, seed, periods, pulses_for, **options):
    bench = Bench(dut, seed=seed, **options)
    await bench.start()
    traffic = Traffic(bench.build, seed)
    await bench.enable()
    await bench.run(traffic.periods(periods, lambda period, beam: pulses_for(traffic, period, beam)))
    await bench.finish()
    return bench


@cocotb.test()
async def test_directed_pulses(dut):
    """White noise over all series for four block periods with swept pulses, backpressure on every port."""
    bench = await run_pulses(dut, 11, 3, directed_pulses)
    assert bench.model.counters["CNT_CAND"] > 0, "the directed pulses produced no candidate in the model"


@cocotb.test()
async def test_single_series(dut):
    """One active series over several blocks, which forces the context read-after-write wait."""
    bench = Bench(dut, seed=31, ctx_latency=100)
    await bench.start(beams=1, trials=1)
    traffic = Traffic(bench.build, 31, beams=1, trials=1)
    await bench.enable()
    blocks = []
    for period in range(6):
        pulses = [Pulse(0, 0, traffic.period_index(period), 100.5 + 10 * period, period % 2, 0, 0, 25.0)] \
            if period else []
        blocks += traffic.block_set(period, 0, pulses)
    await bench.run(blocks)
    counters = await bench.finish()
    assert counters["CNT_GAP"] == 0, f"{counters['CNT_GAP']} gaps counted for one continuous series"
    assert counters["CNT_BLOCK"] == 6, f"CNT_BLOCK is {counters['CNT_BLOCK']} after 6 blocks"
    reads = [address for _, address, _ in bench.env.ctx_mem.read_bursts]
    assert len(reads) == 6, f"{len(reads)} context reads for 6 blocks"


@cocotb.test()
async def test_sample_index_gap(dut):
    """Beam 0 skips a block period, so every series of it has a gap, with a pulse rising at the old block end."""
    bench = Bench(dut, seed=41)
    await bench.start()
    build = bench.build
    traffic = Traffic(build, 41)
    await bench.enable()
    rising = [Pulse(0, 4, traffic.period_index(1), build.block - 1.5, 0, 0, 0, 40.0)]
    blocks = []
    for period in range(5):
        for beam in range(build.beams):
            if beam == 0 and period == 2:
                continue
            pulses = rising if period == 1 else directed_pulses(traffic, period, beam) if period == 4 else []
            blocks += traffic.block_set(period, beam, pulses)
    await bench.run(blocks)
    counters = await bench.finish()
    assert counters["CNT_GAP"] == bench.trials, f"CNT_GAP is {counters['CNT_GAP']}, one beam of gaps expected"
    gap_lists = [records for records in bench.driver.lists if decode_header(records[0])["gap"]]
    assert gap_lists, "no list carries the gap flag"
