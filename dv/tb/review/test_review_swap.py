"""Design review case 9: a peak on a block's last sample confirmed after a bank swap."""

import cocotb

from review_support import (CTRL_ENABLE, CTRL_SWAP, STATUS_BANK, Pulse, ReviewBench, Traffic, candidates_of, describe,
                            lists_of, pending_peak, stamp_position, trace_block)

SEED = 209
TRIALS = 4
PULSE_TRIAL = 2
OLD_DETECT = 10 << 8
NEW_DETECT = 40 << 8
NEW_TRIGGER = 12 << 8

# Larger than the 17 possible fractions, so the two banks' stamps cannot meet
DELAY_STEP = 40


@cocotb.test()
async def test_review_swap_last_sample_peak(dut):
    """The confirmation in the new bank's block set keeps the old bank's verdict and group delay."""
    bench = ReviewBench(dut, seed=SEED, trace=True)
    await bench.start(beams=1, trials=TRIALS, thresholds={"DET": OLD_DETECT})
    build = bench.build
    driver = bench.driver
    traffic = Traffic(build, SEED, beams=1, trials=TRIALS)
    await bench.enable()
    old_index = traffic.period_index(2)
    new_index = traffic.period_index(3)

    # Peak on the last level-0 sample of period 2, with its tail in period 3
    arrival = build.block - 8.0
    pulses = [Pulse(0, PULSE_TRIAL, old_index, arrival, 0, 0, 0, 22.0),
              Pulse(0, PULSE_TRIAL, new_index, arrival - build.block, 0, 0, 0, 22.0)]
    blocks = traffic.block_set(0, 0) + traffic.block_set(1, 0) + traffic.block_set(2, 0, pulses)
    await bench.run(blocks)
    await bench.env.wait_stream_drained()

    # Other thresholds and group delays in the inactive bank, then the swap
    status = await driver.read_value("STATUS")
    old_bank = (status & STATUS_BANK) >> 1
    new_bank = 1 - old_bank
    await driver.load_thresholds(new_bank, {"DET": NEW_DETECT, "TRIG": NEW_TRIGGER})
    new_delays = [delay + DELAY_STEP for delay in bench.group_delays]
    await driver.load_coefficients(bench.coefficients, new_delays)
    await driver.write("CTRL", CTRL_ENABLE | CTRL_SWAP)
    status = await driver.read_value("STATUS")
    assert (status & STATUS_BANK) >> 1 == new_bank, f"STATUS {status:#x}: the swap did not flip the bank"

    await bench.run(traffic.block_set(3, 0, pulses) + traffic.block_set(4, 0))
    await bench.finish()

    # The stimulus reaches the case in the model
    assert pending_peak(trace_block(bench.model, 0, PULSE_TRIAL, old_index), 0, OLD_DETECT), \
        "the model sees no pending peak on the last sample of the old bank's block"

    # Banks of the two block sets
    old_lists = lists_of(driver.lists, 0, old_index)
    new_lists = lists_of(driver.lists, 0, new_index)
    assert len(old_lists) == 1 and len(new_lists) == 1, f"lists around the swap: {old_lists} {new_lists}"
    assert old_lists[0].header["bank"] == old_bank, f"{old_lists[0]} should use bank {old_bank}"
    assert new_lists[0].header["bank"] == new_bank, f"{new_lists[0]} should use bank {new_bank}"

    # Every candidate of the new set is the old block's peak, stamped with the old group delay
    confirmed = [candidate for entry, candidate in candidates_of(driver.lists, 0) if entry.index == new_index]
    assert confirmed, "the peak on the old block's last sample was not reported after the swap"
    for candidate in confirmed:
        template = candidate["template"]
        old_position = stamp_position(candidate, new_index, bench.group_delays[template])
        assert old_position is not None and -24 <= old_position <= -8, \
            f"ToA does not come from offset -1 and the old group delay: {describe(candidate)}"
        assert OLD_DETECT < candidate["snr"] <= NEW_DETECT, \
            f"S/N outside the window that only the old bank's threshold passes: {describe(candidate)}"
        assert candidate["trial"] == PULSE_TRIAL, f"unexpected candidate after the swap: {describe(candidate)}"
