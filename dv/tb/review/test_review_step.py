"""Second review case R2-1: a baseline step of about one raw sigma, seen at every level."""

import math

import cocotb

from review_support import (ReviewBench, Traffic, WritebackLog, clip_fallback_levels, model_stats_after_blocks,
                            series_number, trace_block)

SEED = 221
TRIALS = 2
NOISE_SIGMA = 24.0
STEP = 24.0
STEP_PERIOD = 3
PERIODS = 12
CLIP_K = 2
SHIFT = 2


@cocotb.test()
async def test_review_baseline_step(dut):
    """The baseline follows the step, sigma stays near the noise, and no candidate appears."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(beams=1, trials=TRIALS, thresholds={"CLIPK": CLIP_K, "SHIFT": SHIFT})
    build = bench.build
    traffic = Traffic(build, SEED, beams=1, trials=TRIALS, noise_sigma=NOISE_SIGMA)
    series = [series_number(build, 0, trial) for trial in range(TRIALS)]
    log = WritebackLog(bench.env.ctx_mem, build, series)
    await bench.enable()

    # The step lands halfway through one block and stays
    blocks = []
    for period in range(PERIODS):
        step_blocks = traffic.block_set(period, 0)
        for block in step_blocks:
            if period == STEP_PERIOD:
                block.samples[build.block // 2:] += int(STEP)
            elif period > STEP_PERIOD:
                block.samples += int(STEP)
        blocks += step_blocks
    await bench.run(blocks)
    counters = await bench.finish()

    # The stimulus reaches the clip fallback in the model
    fallback = set()
    for period in range(STEP_PERIOD, PERIODS):
        index = traffic.period_index(period)
        for trial in range(TRIALS):
            entry = trace_block(bench.model, 0, trial, index)
            fallback.update(clip_fallback_levels(bench.block_samples[(0, trial, index)], entry["stats"], CLIP_K,
                                                 build.levels))
    assert fallback, "no level took the unclipped statistics after the step"

    # No false candidate or trigger
    assert counters["CNT_CAND"] == 0, f"CNT_CAND is {counters['CNT_CAND']} on noise with a baseline step"
    assert not bench.env.trig_sink.triggers, "a trigger was sent for noise with a baseline step"

    # Written-back statistics equal the model's after every block
    for trial, number in enumerate(series):
        expected = model_stats_after_blocks(bench.model, build, 0, trial)
        seen = log.snapshots[number]
        assert len(seen) == len(expected), f"series {number}: {len(seen)} writebacks for {len(expected)} blocks"
        for block, (got, want) in enumerate(zip(seen, expected)):
            assert got == want, f"series {number} block {block}: statistics {got}, the model gives {want}"

    # Baseline near the new level and sigma near the noise at every level
    for number in series:
        final = log.snapshots[number][-1]
        for level, (baseline, sigma, _) in enumerate(final):
            scale = 1 << level
            level_sigma = 16 * NOISE_SIGMA * math.sqrt(scale)
            target = 16 * STEP * scale
            assert abs(baseline - target) < level_sigma, \
                f"series {number} level {level}: baseline {baseline / 16:.1f} has not followed the step to " \
                f"{target / 16:.1f}"
            assert 0.7 * level_sigma < sigma < 1.3 * level_sigma, \
                f"series {number} level {level}: sigma {sigma / 16:.1f} against noise of {level_sigma / 16:.1f}"
