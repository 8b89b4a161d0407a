"""Time of arrival of unscattered pulses at the ports, with every list compared with the model."""

import os

import cocotb
import numpy as np
from mfb_model import decode_candidate
from mfb_model import arrival

from mfb_bench import Bench
from mfb_stimulus import Block

# Runs of a seed period, five pulse periods and a closing period, one after another in the same stream. Each run's
# first blocks carry the first flag, so every series seeds again.
RUNS = int(os.environ.get("MFB_TOA_RUNS", "0")) or None
RUNS_BY_BUILD = {"small": 4, "large": 1}
PERIODS = 5
SEED = 611

state = {}


async def run_pulses(dut):
    bench = Bench(dut, seed=SEED, trigger_ready=1.0)
    await bench.start(beams=1, trials=arrival.TRIALS, ring_size=4096, thresholds={"DET": arrival.DET})
    build = bench.build
    rng = np.random.default_rng(SEED)
    runs = RUNS or RUNS_BY_BUILD[build.name]
    run_length = (PERIODS + 2) * build.block
    pulses = []
    blocks = []
    for run in range(runs):
        start = arrival.START + run * run_length
        mine = arrival.make_pulses(build, rng, PERIODS, start=start)
        series = arrival.make_series(build, mine, rng, PERIODS)
        for trial, index, samples, first in arrival.blocks_of(build, series, start):
            blocks.append(Block(0, trial, index, samples, first=first))
        pulses += mine
    await bench.enable()
    await bench.run(blocks)
    await bench.finish()
    return bench, pulses


@cocotb.test()
async def test_lists_equal_model(dut):
    """Every list, trigger and counter of the pulse runs equals the model's."""
    bench, pulses = await run_pulses(dut)
    lists = bench.driver.lists
    assert lists, "no list reached the ring"
    state.update(build=bench.build, pulses=pulses, lists=lists, log=bench.env.log)


@cocotb.test()
async def test_arrival_target(dut):
    """At least 95% of the pulses are stamped within a quarter of a sample of their own level."""
    assert "lists" in state, "the pulse runs did not finish, so there is nothing to measure"
    build, pulses, lists, log = state["build"], state["pulses"], state["lists"], state["log"]
    found = [decode_candidate(record) for records in lists for record in records[1:]]
    rows = [(item, arrival.match(build, item, found)) for item in pulses]
    errors = [arrival.level_error(item, candidate) for item, candidate in rows]
    good = sum(1 for error in errors if arrival.within(error))
    low, high = arrival.interval(good, len(rows))
    log.info("%s build, RTL: ToA within %g of a level sample for %d of %d pulses (%.1f%%, 95%% interval %.1f%% to "
             "%.1f%%), target %.0f%%", build.name, arrival.TOLERANCE, good, len(rows), 100.0 * good / len(rows),
             100.0 * low, 100.0 * high, 100.0 * arrival.TARGET)
    for (item, candidate), error in zip(rows, errors):
        if not arrival.within(error):
            where = "not reported" if candidate is None else \
                f"off by {error:.2f} level samples, reported at level {candidate['level']}"
            log.info("  miss: trial %d arrival %.3f level %d width %d S/N %.1f, %s", item.trial, item.truth(),
                     item.level, item.width, item.snr, where)
    assert good >= arrival.TARGET * len(rows), f"{good} of {len(rows)} pulses within a quarter of a level sample"
