"""Second review case R2-4: interference that extends its cluster in every block."""

import cocotb

from review_support import Pulse, ReviewBench, Traffic, candidates_of, describe, lists_of

SEED = 224
TRIALS = 4
COMB_TRIALS = (1, 2)
COMB_SPACING = 12
FIRST_PERIOD = 1
LAST_PERIOD = 4
PERIODS = 6


@cocotb.test()
async def test_review_repeating_interference(dut):
    """A cluster carried once and extended again closes forced by the end of the next block set."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(beams=1, trials=TRIALS)
    build = bench.build
    traffic = Traffic(build, SEED, beams=1, trials=TRIALS)
    await bench.enable()

    # A comb of narrow pulses over the whole block, in the same trials every period
    def comb(period):
        index = traffic.period_index(period)
        return [Pulse(0, trial, index, float(time), 0, 0, 0, 15.0)
                for trial in COMB_TRIALS for time in range(COMB_SPACING // 2, build.block, COMB_SPACING)]

    blocks = []
    for period in range(PERIODS):
        blocks += traffic.block_set(period, 0, comb(period) if FIRST_PERIOD <= period <= LAST_PERIOD else [])
    await bench.run(blocks)
    counters = await bench.finish()

    # Each carried cluster closes forced in the next block set, with its old members
    forced = [(entry, candidate) for entry, candidate in candidates_of(bench.driver.lists, 0)
              if candidate["forced"]]
    assert forced, "no forced cluster was reported"
    first_carry = traffic.period_index(FIRST_PERIOD + 1)
    reported = [(entry, candidate) for entry, candidate in forced if entry.index == first_carry]
    assert len(reported) == 1, f"{len(reported)} forced clusters in the block set after the interference began"
    entry, candidate = reported[0]
    assert candidate["carried"], f"the forced cluster was not carried: {describe(candidate)}"
    assert candidate["span"] > build.block, \
        f"the forced cluster spans {candidate['span']} samples, so it lacks the previous block's members"
    assert entry.header["forced"] >= 1, f"{entry} counts no forced close"

    # The counter agrees with the records
    assert counters["CNT_FORCED"] >= 1, f"CNT_FORCED is {counters['CNT_FORCED']}"
    assert counters["CNT_FORCED"] == sum(1 for _, candidate in forced if candidate["carried"]), \
        f"CNT_FORCED is {counters['CNT_FORCED']}, the lists hold " \
        f"{sum(1 for _, candidate in forced if candidate['carried'])} carried forced clusters"

    # Nothing stays carried once the interference stops
    after = traffic.period_index(LAST_PERIOD + 1)
    late = [candidate for entry, candidate in candidates_of(bench.driver.lists, 0)
            if entry.index >= after and candidate["carried"]]
    assert not late, "a carried cluster outlived the interference: " + "; ".join(map(describe, late))
    flushed = [entry for entry in lists_of(bench.driver.lists, 0) if entry.flush]
    assert not flushed, f"the flush still found carried clusters: {flushed}"
