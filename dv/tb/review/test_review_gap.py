"""Design review case 2: a sample-index gap right after a pulse that rises at the old block's end."""

import cocotb

from review_support import (IRQ_GAP, Pulse, ReviewBench, Traffic, candidates_of, describe, lists_of, pending_peak,
                            trace_block)

SEED = 201
TRIALS = 4
PENDING_TRIAL = 1
RISING_TRIAL = 2
GAP_PULSE_TRIAL = 3


@cocotb.test()
async def test_review_gap_after_rising_pulse(dut):
    """The gap block neither confirms the old block's pending peak nor filters against its history."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(beams=1, trials=TRIALS)
    build = bench.build
    traffic = Traffic(build, SEED, beams=1, trials=TRIALS)
    await bench.enable()
    detect = 10 << 8
    old_index = traffic.period_index(1)
    gap_index = traffic.period_index(3)

    # One pulse peaks on the last sample, the other is still rising there
    end = build.block
    old_pulses = [Pulse(0, PENDING_TRIAL, old_index, end - 8.0, 0, 0, 0, 30.0),
                  Pulse(0, RISING_TRIAL, old_index, end - 7.6, 0, 1, 0, 30.0)]
    gap_pulses = [Pulse(0, GAP_PULSE_TRIAL, gap_index, 60.5, 0, 0, 0, 25.0)]

    # Period 2 never arrives, so every series of the beam sees a gap in period 3
    blocks = traffic.block_set(0, 0) + traffic.block_set(1, 0, old_pulses)
    blocks += traffic.block_set(3, 0, gap_pulses) + traffic.block_set(4, 0)
    await bench.run(blocks)
    counters = await bench.finish()
    irq_status = await bench.driver.read_value("IRQ_STATUS")

    # The stimulus reaches the case in the model
    model = bench.model
    assert pending_peak(trace_block(model, 0, PENDING_TRIAL, old_index), 0, detect), \
        "the model sees no pending peak on the last sample of the old block"
    rising = trace_block(model, 0, RISING_TRIAL, old_index)["outputs"][0].max(axis=0)
    assert rising[-1] > detect and rising[-1] > rising[-2], "the second pulse is not rising at the old block end"

    # Gap counted and flagged
    assert counters["CNT_GAP"] == TRIALS, f"CNT_GAP is {counters['CNT_GAP']}, every series of the beam had a gap"
    assert irq_status & IRQ_GAP, f"IRQ_STATUS {irq_status:#x} does not show the gap"
    gap_lists = lists_of(bench.driver.lists, 0, gap_index)
    assert len(gap_lists) == 1, f"{len(gap_lists)} lists for the gap block set"
    assert gap_lists[0].header["gap"], f"{gap_lists[0]} lacks the gap flag"
    for entry in lists_of(bench.driver.lists, 0):
        if entry.index != gap_index:
            assert not entry.header["gap"], f"{entry} carries the gap flag without a gap"

    # Nothing from the old history, and the new pulse is stamped and flagged
    gap_candidates = [candidate for entry, candidate in candidates_of(bench.driver.lists, 0)
                      if entry.index == gap_index]
    for candidate in gap_candidates:
        assert candidate["trial_lo"] == candidate["trial_hi"] == GAP_PULSE_TRIAL, \
            f"the gap block set reports a candidate outside the new pulse: {describe(candidate)}"
        assert candidate["gap"], f"candidate of a gap block without the gap flag: {describe(candidate)}"
    assert gap_candidates, "the pulse inside the gap block was not reported"
