"""Design review case 6: a pulse at the deepest level straddling a block boundary."""

import cocotb

from review_support import (Pulse, ReviewBench, Traffic, candidates_of, describe, model_members, near_time,
                            overlaps_trials)

SEED = 206
TRIALS = 4
PULSE_TRIALS = (1, 2)


@cocotb.test()
async def test_review_straddle_deepest_level(dut):
    """Members on both sides of the boundary end up in exactly one cluster, carried into the next set."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(beams=1, trials=TRIALS)
    build = bench.build
    traffic = Traffic(build, SEED, beams=1, trials=TRIALS)
    await bench.enable()
    deepest = build.levels - 1
    first_index = traffic.period_index(2)
    second_index = traffic.period_index(3)

    # The same wide pulse seen from both blocks
    arrival = build.block - 3.0 * (1 << deepest)
    pulses = []
    for trial in PULSE_TRIALS:
        pulses.append(Pulse(0, trial, first_index, arrival, deepest, 1, 0, 30.0))
        pulses.append(Pulse(0, trial, second_index, arrival - build.block, deepest, 1, 0, 30.0))
    blocks = []
    for period in range(5):
        blocks += traffic.block_set(period, 0, pulses)
    await bench.run(blocks)
    counters = await bench.finish()

    # The stimulus reaches the case in the model
    before = model_members(bench.model, 0, {first_index})
    after = model_members(bench.model, 0, {second_index})
    assert before and after, f"the model confirms {len(before)} members before and {len(after)} after the boundary"
    assert any(member.level == deepest for member in after), "no deepest-level member after the boundary"

    # Exactly one cluster for the pulse, carried and closed normally
    centre = first_index + int(arrival)
    reach = build.taps << deepest
    hits = [(entry, candidate) for entry, candidate in candidates_of(bench.driver.lists, 0)
            if overlaps_trials(candidate, *PULSE_TRIALS) and near_time(candidate, centre, reach)]
    assert len(hits) == 1, f"the straddling pulse was reported {len(hits)} times: " + \
        "; ".join(describe(candidate) for _, candidate in hits)
    entry, candidate = hits[0]
    assert entry.index == second_index, f"the cluster closed in {entry}, not in the next block set"
    assert candidate["carried"] and not candidate["forced"], f"expected carried and not forced: {describe(candidate)}"
    assert candidate["level_hi"] == deepest, f"the cluster lacks its deepest-level member: {describe(candidate)}"
    assert candidate["members"] == len(before) + len(after), \
        f"{candidate['members']} members reported, the model confirmed {len(before) + len(after)}"
    assert counters["CNT_DISCARD"] == 0, f"CNT_DISCARD is {counters['CNT_DISCARD']}, so a cluster may be hidden"
