"""Second review case R2-5: a carried cluster's box takes in a pulse that no member is near."""

import cocotb

from review_support import (Pulse, ReviewBench, Traffic, candidates_of, friends_of_friends, group_signature,
                            model_members, record_signature)

SEED = 225
TRIALS = 8
DRIFT_TRIALS = range(1, 7)
DRIFT_START = 200.0
DRIFT_STEP = 8.0
UNRELATED_TRIAL = 1
UNRELATED_ARRIVAL = -3.0
LINK = 16


def signatures_seen(lists, beam, indices):
    return sorted(record_signature(candidate) for entry, candidate in candidates_of(lists, beam)
                  if entry.index in indices)


@cocotb.test()
async def test_review_box_absorbs_unrelated_pulse(dut):
    """Clusters must match friends-of-friends over the candidates. The box rule merges the unrelated pulse."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(trials=TRIALS, thresholds={"LINK": LINK})
    build = bench.build
    traffic = Traffic(build, SEED, trials=TRIALS)
    await bench.enable()
    drift_index = traffic.period_index(1)
    next_index = traffic.period_index(2)

    # The same drifting pulse near the end of a block in both beams
    def drift(beam):
        return [Pulse(beam, trial, drift_index, DRIFT_START + DRIFT_STEP * (trial - DRIFT_TRIALS[0]), 0, 0, 0, 25.0)
                for trial in DRIFT_TRIALS]

    # Beam 0 also gets an unrelated pulse at the block boundary, which only the next block confirms
    unrelated = [Pulse(0, UNRELATED_TRIAL, drift_index, build.block + UNRELATED_ARRIVAL, 0, 0, 0, 25.0),
                 Pulse(0, UNRELATED_TRIAL, next_index, UNRELATED_ARRIVAL, 0, 0, 0, 25.0)]
    pulses = {0: drift(0) + unrelated, 1: drift(1)}
    blocks = []
    for period in range(4):
        for beam in range(build.beams):
            blocks += traffic.block_set(period, beam, pulses[beam])
    await bench.run(blocks)
    await bench.finish()

    # Friends-of-friends over the candidates of both block sets, against the reported clusters
    indices = {drift_index, next_index}
    outcome = {}
    for beam in range(build.beams):
        groups = friends_of_friends(model_members(bench.model, beam, indices), LINK)
        outcome[beam] = (sorted(group_signature(group) for group in groups),
                         signatures_seen(bench.driver.lists, beam, indices))
    expected, seen = outcome[1]
    assert len(expected) == 1 and seen == expected, \
        f"beam 1 without the unrelated pulse: friends-of-friends gives {expected}, the block reports {seen}"
    expected, seen = outcome[0]
    assert len(expected) == 2, f"friends-of-friends should keep the unrelated pulse apart: {expected}"
    assert seen == expected, \
        f"beam 0: friends-of-friends gives {len(expected)} clusters {expected}, the block reports {len(seen)} {seen}"


CLOSE_SEED = 226
CLOSE_DRIFT_TRIALS = range(1, 8)
CLOSE_DRIFT_START = 190.0
CLOSE_TRIALS = (1, 3)
CLOSE_ARRIVAL = -6.0


@cocotb.test()
async def test_review_box_keeps_close_clusters_apart(dut):
    """Two pulses at the block end inside a carried drift's old box, far from its members, stay three clusters."""
    bench = ReviewBench(dut, seed=CLOSE_SEED, trace=True)
    await bench.start(trials=TRIALS, thresholds={"LINK": LINK})
    build = bench.build
    traffic = Traffic(build, CLOSE_SEED, trials=TRIALS)
    await bench.enable()
    drift_index = traffic.period_index(1)
    next_index = traffic.period_index(2)

    # The drift ends within the link of the close pulses' time only at trials two or more away from them
    drift = [Pulse(0, trial, drift_index, CLOSE_DRIFT_START + DRIFT_STEP * (trial - CLOSE_DRIFT_TRIALS[0]), 0, 0, 0,
                   25.0) for trial in CLOSE_DRIFT_TRIALS]
    close = [Pulse(0, trial, index, arrival, 0, 0, 0, 25.0) for trial in CLOSE_TRIALS
             for index, arrival in ((drift_index, build.block + CLOSE_ARRIVAL), (next_index, CLOSE_ARRIVAL))]
    blocks = []
    for period in range(4):
        for beam in range(build.beams):
            blocks += traffic.block_set(period, beam, drift + close if beam == 0 else [])
    await bench.run(blocks)
    await bench.finish()

    indices = {drift_index, next_index}
    groups = friends_of_friends(model_members(bench.model, 0, indices), LINK)
    expected = sorted(group_signature(group) for group in groups)
    seen = signatures_seen(bench.driver.lists, 0, indices)
    assert len(expected) == 3, f"friends-of-friends should give the drift and the two close pulses: {expected}"
    assert seen == expected, f"friends-of-friends gives {expected}, the block reports {seen}"
    carried = [candidate for _, candidate in candidates_of(bench.driver.lists, 0) if candidate["carried"]]
    assert any(candidate["trial_lo"] <= CLOSE_DRIFT_TRIALS[0] and candidate["trial_hi"] >= CLOSE_DRIFT_TRIALS[-1]
               for candidate in carried), "the drift was not reported as a carried cluster over its trials"
