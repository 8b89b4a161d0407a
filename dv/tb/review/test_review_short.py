"""Second review case R2-2: a short block on a negative baseline."""

import cocotb

from review_support import ReviewBench, Traffic, WritebackLog, model_stats_after_blocks, series_number

SEED = 222
TRIALS = 2
BASELINE = -2000.0
SHORT_TRIAL = 1
SHORT_PERIOD = 3
PERIODS = 6

# 41 beats end inside a deepest-level sample, so one level sample mixes data and padding
SHORT_BEATS = 41


@cocotb.test()
async def test_review_short_negative_baseline(dut):
    """The padding raises no candidate or trigger, the statistics are kept, and the next block is a gap."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(beams=1, trials=TRIALS)
    build = bench.build
    traffic = Traffic(build, SEED, beams=1, trials=TRIALS)
    short_series = series_number(build, 0, SHORT_TRIAL)
    log = WritebackLog(bench.env.ctx_mem, build, [short_series])
    await bench.enable()

    blocks = []
    for period in range(PERIODS):
        period_blocks = traffic.block_set(period, 0, offset=BASELINE)
        if period == SHORT_PERIOD:
            period_blocks[SHORT_TRIAL].data_beats = SHORT_BEATS
        blocks += period_blocks
    await bench.run(blocks)
    counters = await bench.finish()

    # Framing seen as a short block and a gap
    assert counters["CNT_SHORT"] == 1, f"CNT_SHORT is {counters['CNT_SHORT']}"
    assert counters["CNT_GAP"] == 1, f"CNT_GAP is {counters['CNT_GAP']}, the block after the short one is a gap"

    # No false candidate or trigger
    assert counters["CNT_CAND"] == 0, f"CNT_CAND is {counters['CNT_CAND']} on noise with a short block"
    assert not bench.env.trig_sink.triggers, "a trigger was sent for a short block of noise"

    # Statistics kept through the short block, and equal to the model's throughout
    seen = log.snapshots[short_series]
    assert len(seen) == PERIODS, f"{len(seen)} writebacks of the short block's series for {PERIODS} blocks"
    assert seen[SHORT_PERIOD] == seen[SHORT_PERIOD - 1], \
        f"the short block changed its statistics from {seen[SHORT_PERIOD - 1]} to {seen[SHORT_PERIOD]}"
    expected = model_stats_after_blocks(bench.model, build, 0, SHORT_TRIAL)
    for block, (got, want) in enumerate(zip(seen, expected)):
        assert got == want, f"block {block}: statistics {got}, the model gives {want}"
    for level, (baseline, _, _) in enumerate(seen[SHORT_PERIOD]):
        assert baseline < 0, f"level {level}: baseline {baseline / 16:.1f} is not the negative one"
