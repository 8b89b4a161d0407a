"""Second review case R2-3: a missing trial inside a block set while a cluster is carried over the block end."""

import cocotb

from review_support import (Pulse, ReviewBench, Traffic, candidates_of, describe, lists_of, model_members, near_time,
                            overlaps_trials)

SEED = 223
TRIALS = 6
PULSE_TRIALS = (1, 2, 3, 4)
MISSING_TRIAL = 2
PERIODS = 4


@cocotb.test()
async def test_review_missing_trial_with_carry(dut):
    """The set stays open over the missing trial, so the carried pulse is one cluster in one list a period."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(beams=1, trials=TRIALS)
    build = bench.build
    traffic = Traffic(build, SEED, beams=1, trials=TRIALS)
    await bench.enable()
    level = 2
    first_index = traffic.period_index(1)
    second_index = traffic.period_index(2)

    # A pulse over four trials across the end of period 1
    arrival = build.block - 2.5 * (1 << level)
    pulses = []
    for trial in PULSE_TRIALS:
        pulses.append(Pulse(0, trial, first_index, arrival, level, 0, 0, 25.0))
        pulses.append(Pulse(0, trial, second_index, arrival - build.block, level, 0, 0, 25.0))

    blocks = []
    for period in range(PERIODS):
        period_blocks = traffic.block_set(period, 0, pulses)
        if period == 2:
            period_blocks = [block for block in period_blocks if block.trial != MISSING_TRIAL]
        blocks += period_blocks
    await bench.run(blocks)
    counters = await bench.finish()

    # The stimulus reaches the case in the model
    late = [member for member in model_members(bench.model, 0, {second_index}) if member.trial > MISSING_TRIAL]
    assert late, "the model has no member of the pulse after the missing trial"

    # Counted as missing, and no order break
    assert counters["CNT_MISSING"] == 1, f"CNT_MISSING is {counters['CNT_MISSING']}"
    assert counters["CNT_ORDER"] == 0, f"CNT_ORDER is {counters['CNT_ORDER']}"

    # One list a period, none flagged as a break
    for period in range(PERIODS):
        found = lists_of(bench.driver.lists, 0, traffic.period_index(period), flush=False)
        assert len(found) == 1, f"period {period} has {len(found)} lists: {found}"
        assert not found[0].header["brk"], f"{found[0]} is flagged as a break"

    # One cluster for the pulse, carried, with members on both sides of the missing trial
    centre = first_index + int(arrival)
    reach = build.taps << level
    hits = [(entry, candidate) for entry, candidate in candidates_of(bench.driver.lists, 0)
            if overlaps_trials(candidate, PULSE_TRIALS[0], PULSE_TRIALS[-1]) and near_time(candidate, centre, reach)]
    assert len(hits) == 1, f"the pulse was reported {len(hits)} times: " + \
        "; ".join(describe(candidate) for _, candidate in hits)
    entry, candidate = hits[0]
    assert entry.index == second_index, f"the carried cluster closed in {entry}"
    assert candidate["carried"] and not candidate["forced"], f"expected carried and not forced: {describe(candidate)}"
    assert (candidate["trial_lo"], candidate["trial_hi"]) == (PULSE_TRIALS[0], PULSE_TRIALS[-1]), \
        f"the cluster does not span trials {PULSE_TRIALS[0]} to {PULSE_TRIALS[-1]}: {describe(candidate)}"
