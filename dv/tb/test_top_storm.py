"""Candidate storms near the specification's worst-case rate, compared record for record with the model."""

import cocotb
import numpy as np

from mfb_bench import Bench
from mfb_stimulus import Block, quantize

# The lowest detection and trigger thresholds, so that every local maximum is a candidate and every record a trigger
LOWEST_THRESHOLD = 0x80000
STORM_AMPLITUDES = (1600, 400, 100, 25)
STORM_NOISE = 20.0
STORM_PERIODS = 3
START_INDEX = 1 << 20


def storm_samples(build, rng):
    """A square wave at every level, each twice the period and a quarter the height of the one below it.

    Level L then alternates high and low on every level sample, so every other level sample is a local maximum
    of the selected filter output, and the waves of the levels above only tilt it.
    """
    position = np.arange(build.block)
    samples = rng.normal(0.0, STORM_NOISE, build.block)
    for level in range(build.levels):
        samples += STORM_AMPLITUDES[level] * np.where((position >> level) & 1, -1.0, 1.0)
    return quantize(samples)


def storm_blocks(build, rng, beams, trials, periods):
    blocks = []
    for period in range(periods):
        for beam in range(beams):
            for trial in range(trials):
                blocks.append(Block(beam, trial, START_INDEX + period * build.block, storm_samples(build, rng),
                                    first=period == 0))
    return blocks


async def run_storm(dut, seed, link, trials):
    bench = Bench(dut, seed=seed, memory_ready=0.6, trigger_ready=0.4)
    thresholds = {"DET": LOWEST_THRESHOLD, "TRIG": LOWEST_THRESHOLD, "LINK": link}
    await bench.start(trials=trials, thresholds=thresholds)
    build = bench.build
    bench.trigger_drops_allowed = True
    await bench.enable()
    blocks = storm_blocks(build, np.random.default_rng(seed), build.beams, trials, STORM_PERIODS)
    await bench.run(blocks, drain_every=256)
    accepted = list(bench.env.stream_monitor.accepted)
    counters = await bench.finish()

    # The first block of every series is a seed block and emits no candidate
    storm_blocks_seen = counters["CNT_BLOCK"] - build.beams * trials
    rate = counters["CNT_CAND"] / storm_blocks_seen
    worst = build.slots // 2
    clocks = (accepted[-1] - accepted[0]) / counters["CNT_BLOCK"]
    bench.env.log.info("storm: %.1f candidates a series-block against the worst case of %d, %.0f input clocks a "
                       "series-block of %d slots, %d lists, %d records, %d triggers, %d early closes",
                       rate, worst, clocks, build.slots, len(bench.driver.lists),
                       sum(len(records) - 1 for records in bench.driver.lists),
                       len(bench.scoreboard.matched_triggers), counters["CNT_EARLY"])
    assert rate <= worst, f"{rate:.1f} candidates a series-block, above the specification's bound of {worst}"
    assert rate >= 0.9 * worst, f"only {rate:.1f} candidates a series-block, far from the worst case of {worst}"
    return bench, counters


@cocotb.test()
async def test_dense_storm_merges(dut):
    """A candidate on every other level sample of every level and trial, all linking into few large clusters."""
    bench, counters = await run_storm(dut, 111, link=16, trials=16)
    assert counters["CNT_EARLY"] == 0, f"{counters['CNT_EARLY']} early closes, the merges should keep the table free"


@cocotb.test()
async def test_dense_storm_full_table(dut):
    """The same storm with no time link, so that nearly every candidate opens an entry in a full table."""
    bench, counters = await run_storm(dut, 112, link=0, trials=8)
    assert counters["CNT_EARLY"] > counters["CNT_CAND"] // 2, \
        f"only {counters['CNT_EARLY']} early closes for {counters['CNT_CAND']} candidates"
