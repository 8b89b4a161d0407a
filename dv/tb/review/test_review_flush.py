"""Second review case R2-6: disabling the block while a cluster is carried."""

import cocotb

from review_support import (IRQ_IDLE, Pulse, ReviewBench, Traffic, candidates_of, describe, disable_until_idle,
                            lists_of, near_time, overlaps_trials)

SEED = 226
TRIALS = 4
PULSE_TRIALS = (1, 2)
OPEN_SET_TRIALS = 3
QUIET_CYCLES = 2000
RESTART_PERIOD = 5


@cocotb.test()
async def test_review_disable_with_carry(dut):
    """The carried cluster leaves in a flush list before idle, and the next enable reports nothing of it."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(trials=TRIALS)
    build = bench.build
    driver = bench.driver
    traffic = Traffic(build, SEED, trials=TRIALS)
    await bench.enable()
    last_index = traffic.period_index(2)
    level = 1

    # Beam 0 ends on a pulse near the block end, beam 1 stops with its set still open
    arrival = build.block - 40.0
    pulses = {beam: [Pulse(beam, trial, last_index, arrival, level, 0, 0, 25.0) for trial in PULSE_TRIALS]
              for beam in range(build.beams)}
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1) + traffic.block_set(1, 0) + traffic.block_set(1, 1)
    blocks += traffic.block_set(2, 0, pulses[0]) + traffic.block_set(2, 1, pulses[1], trials=OPEN_SET_TRIALS)
    await bench.run(blocks)
    await bench.env.wait_stream_drained()

    # Disable, and every list must be in the ring when idle is seen
    head = await disable_until_idle(bench)
    bench.model.flush()
    await driver.drain_ring()
    irq_status = await driver.read_value("IRQ_STATUS")
    assert irq_status & IRQ_IDLE, f"IRQ_STATUS {irq_status:#x} does not show idle"
    written = sum(len(records) for records in driver.lists)
    assert written == head & 0xFFFFF, f"head {head:#x} at idle, {written} records read by then"
    await bench.env.wait_cycles(QUIET_CYCLES)
    assert await driver.drain_ring() == 0, "records reached the ring after idle"

    # The carried cluster closed normally in beam 0's flush list
    flushed = lists_of(driver.lists, 0, flush=True)
    assert len(flushed) == 1, f"beam 0 has {len(flushed)} flush lists"
    flush_list = flushed[0]
    assert flush_list.index == last_index, f"{flush_list} should carry the index of the set that carried it"
    assert not flush_list.header["gap"] and not flush_list.header["brk"], f"{flush_list} has gap or break set"
    centre = last_index + int(arrival)
    reach = build.taps << level
    old = [candidate for candidate in flush_list.candidates if overlaps_trials(candidate, *PULSE_TRIALS)]
    assert len(old) == 1, f"the flush list holds {len(old)} clusters of the carried pulse"
    assert old[0]["carried"] and not old[0]["forced"], f"expected carried and not forced: {describe(old[0])}"

    # Beam 1's open set closed at the flush without carrying, and nothing was counted missing
    assert not lists_of(driver.lists, 1, flush=True), "beam 1 carried a cluster out of its open set"
    open_lists = lists_of(driver.lists, 1, last_index)
    assert len(open_lists) == 1, f"beam 1 has {len(open_lists)} lists for its open set"
    hits = [candidate for candidate in open_lists[0].candidates if overlaps_trials(candidate, *PULSE_TRIALS)]
    assert len(hits) == 1 and not hits[0]["carried"] and not hits[0]["forced"], \
        "beam 1's pulse should close normally in its own list: " + "; ".join(map(describe, hits))
    counters = await driver.counters()
    assert counters["CNT_MISSING"] == 0 and counters["CNT_ORDER"] == 0, \
        f"the flush counted {counters['CNT_MISSING']} missing trials and {counters['CNT_ORDER']} order errors"

    # The next observation starts later, so its first blocks are gaps and nothing old is confirmed
    before = len(driver.lists)
    await bench.enable()
    await bench.run(traffic.block_set(RESTART_PERIOD, 0) + traffic.block_set(RESTART_PERIOD, 1))
    counters = await bench.finish()
    later = driver.lists[before:]
    assert later, "no list after the block was enabled again"
    for records in later:
        assert len(records) == 1, f"a list after the new enable holds {len(records) - 1} candidates"
    for beam in range(build.beams):
        seen = [candidate for entry, candidate in candidates_of(driver.lists, beam)
                if overlaps_trials(candidate, *PULSE_TRIALS) and near_time(candidate, centre, reach)]
        assert len(seen) == 1, f"beam {beam}: the pulse was reported {len(seen)} times"
