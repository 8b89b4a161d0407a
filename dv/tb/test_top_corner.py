"""Corner cases at the top level on the small build, compared record for record with the model."""

import cocotb

from mfb_bench import Bench
from mfb_ctx_mem import RESP_DECERR, RESP_SLVERR
from mfb_driver import (COEF_BASE, CTRL_ENABLE, CTRL_SWAP, GD_BASE, IRQ_BITS, LOST_RECORD, RESP_OKAY, RESP_SLVERR,
                        STATUS_BANK, STATUS_SWAP_PENDING, address_of)
from mfb_model import decode_candidate, decode_header
from mfb_stimulus import Pulse, Traffic, directed_pulses, pulse_samples, quantize

# Eight trials a beam keep these runs short, and every case still spans several trials
CORNER_TRIALS = 8


@cocotb.test()
async def test_bank_swap_under_traffic(dut):
    """Swap to a bank with other thresholds and group delays between two block sets, with a last-sample peak."""
    bench = Bench(dut, seed=51)
    await bench.start(trials=CORNER_TRIALS)
    build = bench.build
    driver = bench.driver
    traffic = Traffic(build, 51, trials=CORNER_TRIALS)
    await bench.enable()

    def last_sample_pulse(period, beam):
        return [Pulse(beam, 6, traffic.period_index(period), build.block - 1.0, 0, 0, 0, 35.0)]

    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    blocks += traffic.block_set(1, 0, last_sample_pulse(1, 0)) + traffic.block_set(1, 1, last_sample_pulse(1, 1))
    bench.send(blocks)

    # new thresholds and group delays in the inactive bank while the stream runs, then the swap once it has gone in
    old_bank = bench.model.bank
    await driver.load_thresholds(1 - old_bank, {"DET": 0x00C00, "TRIG": 0x01000, "LINK": 24})
    shifted = [gd + 16 for gd in bench.group_delays]
    await driver.load_coefficients(bench.coefficients, shifted)
    await bench.drain_while_streaming(drain_every=64)
    await driver.write("CTRL", CTRL_ENABLE | CTRL_SWAP, expect=RESP_OKAY)
    status = await driver.read_value("STATUS")
    assert (status & STATUS_BANK) >> 1 == 1 - old_bank, f"STATUS {status:#x}: new block sets still use the old bank"

    # The last lists of the old bank are still on their way to the ring, so the model refuses both writes
    assert bench.model.swap_pending, "every old list was in the ring before the swap, so the case was not reached"
    await driver.write(f"DET{old_bank}", 0x00B00)
    await driver.write(GD_BASE, 0)

    blocks = []
    for period in (2, 3):
        for beam in range(build.beams):
            blocks += traffic.block_set(period, beam, directed_pulses(traffic, period, beam))
    await bench.run(blocks)
    await bench.finish()
    banks = {decode_header(records[0])["bank"] for records in bench.driver.lists}
    assert banks == {0, 1}, f"lists used banks {banks}, both expected"


@cocotb.test()
async def test_bank_writes_while_swap_pending(dut):
    """A swap requested inside an open block set stays pending, refuses bank writes, and lets the old list out."""
    bench = Bench(dut, seed=53)
    await bench.start(trials=CORNER_TRIALS)
    build = bench.build
    driver = bench.driver
    traffic = Traffic(build, 53, trials=CORNER_TRIALS)
    await bench.enable()

    # first half of a set on the old bank, taken in by the block
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    open_set = traffic.block_set(1, 0, directed_pulses(traffic, 1, 0))
    half = CORNER_TRIALS // 2
    await bench.run(blocks + open_set[:half])
    await bench.env.wait_stream_drained()

    old_bank = (await driver.read_value("STATUS") & STATUS_BANK) >> 1
    await driver.load_thresholds(1 - old_bank, {"DET": 0x00C00, "TRIG": 0x01000})
    await driver.write("CTRL", CTRL_ENABLE | CTRL_SWAP, expect=RESP_OKAY)
    status = await driver.read_value("STATUS")
    assert status & STATUS_SWAP_PENDING, f"STATUS {status:#x}: no swap pending with a set open on the old bank"
    assert (status & STATUS_BANK) >> 1 == 1 - old_bank, f"STATUS {status:#x}: the bank did not flip at once"

    # Every write to either threshold bank or the window is refused and changes nothing, as in the model
    refused = [f"DET{old_bank}", f"TRIG{1 - old_bank}", f"LINK{1 - old_bank}", GD_BASE + 4,
               COEF_BASE + 4 * (32 * (build.templates - 1) + 3)]
    for register in refused:
        await driver.write(register, 0x155, expect=RESP_SLVERR)
    for register in refused:
        value = await driver.read_value(register)
        expected, _ = bench.model.read_reg(address_of(register))
        assert value == expected, f"{register} reads {value:#x} after a refused write, the model {expected:#x}"
    status = await driver.read_value("STATUS")
    assert status & STATUS_SWAP_PENDING, f"STATUS {status:#x}: the swap ended before the open set was sent"

    # rest of the set, whose list carries the old bank, then sets on the new bank
    blocks = open_set[half:] + traffic.block_set(1, 1, directed_pulses(traffic, 1, 1))
    for beam in range(build.beams):
        blocks += traffic.block_set(2, beam, directed_pulses(traffic, 2, beam))
    await bench.run(blocks)
    await bench.finish()
    status = await driver.read_value("STATUS")
    assert not status & STATUS_SWAP_PENDING, f"STATUS {status:#x}: the swap still pends at idle"
    banks = [decode_header(records[0])["bank"] for records in bench.driver.lists]
    assert old_bank in banks and 1 - old_bank in banks, f"lists used banks {banks}, both expected"


@cocotb.test()
async def test_full_ring_trigger_stall(dut):
    """A small ring left full while the trigger stream is stalled, then recovery."""
    bench = Bench(dut, seed=61, trigger_ready=0.0)
    await bench.start(ring_size=6, thresholds={"TRIG": 0x00C00}, trials=CORNER_TRIALS)
    build = bench.build
    traffic = Traffic(build, 61, trials=CORNER_TRIALS)
    await bench.enable()
    bench.drops_allowed = True
    bench.trigger_drops_allowed = True

    def many_pulses(period, beam):
        return traffic.random_pulses(period, beam, 4, snr_range=(20.0, 40.0)) if period else []

    bench.send(traffic.periods(4, many_pulses))
    await bench.drain_while_streaming(drain=False)
    await bench.env.wait_cycles(3000)
    counters = await bench.driver.counters()
    assert counters["CNT_LIST_DROP"] > 0, "the ring never filled, so the test did not reach its case"
    assert counters["CNT_TRIG_DROP"] > 0, "no trigger was dropped with the stream stalled"

    # recovery
    bench.env.trig_sink.ready_probability = 0.8
    await bench.driver.drain_ring()
    blocks = []
    for period in (4, 5):
        blocks += traffic.block_set(period, 0, many_pulses(period, 0)) + traffic.block_set(period, 1)
    await bench.run(blocks, drain_every=128)
    await bench.finish()
    assert len(bench.scoreboard.matched_lists) > 0, "no list reached the ring after recovery"


@cocotb.test()
async def test_straddle_deepest_level(dut):
    """A wide pulse at the deepest level across a block boundary is reported once, as the model reports it."""
    bench = Bench(dut, seed=71)
    await bench.start(trials=CORNER_TRIALS)
    build = bench.build
    traffic = Traffic(build, 71, trials=CORNER_TRIALS)
    await bench.enable()
    level = build.levels - 1
    arrival = build.block - 0.25 * (1 << level)
    straddle = []
    for beam in range(build.beams):
        for trial in (4, 5):
            straddle.append(Pulse(beam, trial, traffic.period_index(2), arrival, level, 1, 0, 30.0))
            straddle.append(Pulse(beam, trial, traffic.period_index(3), arrival - build.block, level, 1, 0, 30.0))
    blocks = []
    for period in range(5):
        for beam in range(build.beams):
            blocks += traffic.block_set(period, beam, straddle)
    await bench.run(blocks)
    await bench.finish()

    # one cluster per beam for the pulse, wherever it was reported
    centre = traffic.period_index(2) + arrival
    reach = build.taps << level
    for beam in range(build.beams):
        hits = [fields for records in bench.driver.lists for fields in map(decode_candidate, records[1:])
                if fields["beam"] == beam and abs(fields["toa_int"] - centre) < reach
                and fields["trial_lo"] <= 5 and fields["trial_hi"] >= 4]
        assert len(hits) == 1, f"beam {beam}: the straddling pulse was reported {len(hits)} times"


@cocotb.test()
async def test_candidate_storm(dut):
    """A detection threshold of 1.0 makes noise peaks on a large share of samples, with many merges."""
    bench = Bench(dut, seed=81)
    await bench.start(thresholds={"DET": 0x00100, "TRIG": 0x01800}, trials=CORNER_TRIALS)
    traffic = Traffic(bench.build, 81, trials=CORNER_TRIALS)
    await bench.enable()
    await bench.run(traffic.periods(3, lambda period, beam: directed_pulses(traffic, period, beam)))
    accepted = list(bench.env.stream_monitor.accepted)
    await bench.finish()
    blocks = bench.model.counters["CNT_BLOCK"]
    candidates = bench.model.counters["CNT_CAND"]
    assert candidates > 20 * blocks, "the storm produced too few candidates to matter"

    # The specification bounds the peak detector at one candidate per two slots
    slots = bench.build.slots
    clocks = accepted[-1] - accepted[0]
    bench.env.log.info("storm: %.1f candidates and %.0f input clocks a series-block of %d slots",
                       candidates / blocks, clocks / blocks, slots)
    assert candidates <= blocks * slots // 2, f"{candidates} candidates in {blocks} series-blocks"


@cocotb.test()
async def test_constant_input(dut):
    """Constant series drive sigma to its floor, and a pulse on one saturates its S/N as the model does."""
    bench = Bench(dut, seed=91)
    await bench.start(thresholds={"FLOOR": 4}, trials=CORNER_TRIALS)
    build = bench.build
    flat = Traffic(build, 91, beams=1, trials=CORNER_TRIALS, noise_sigma=0.0)
    noisy = Traffic(build, 92, trials=CORNER_TRIALS)
    await bench.enable()
    blocks = []
    for period in range(4):
        index = flat.period_index(period)
        pulses = [Pulse(0, 3, index, 150.0, 1, 0, 0, 2.0)] if period == 3 else []
        flat_set = flat.block_set(period, 0, pulses, offset=100.0)
        blocks += flat_set + noisy.block_set(period, 1, directed_pulses(noisy, period, 1))
    await bench.run(blocks)
    await bench.finish()


@cocotb.test()
async def test_ring_write_errors(dut):
    """A list header answered SLVERR whose data landed and a candidate answered DECERR whose data was lost."""
    bench = Bench(dut, seed=95)
    await bench.start(trials=CORNER_TRIALS)
    build = bench.build
    ring = bench.env.ring_mem
    traffic = Traffic(build, 95, trials=CORNER_TRIALS)
    await bench.enable()
    bench.send(traffic.periods(3, lambda period, beam: directed_pulses(traffic, period, beam)))

    # Record writes are numbered in list order, as nothing is dropped from a ring drained this often
    with_candidates = [number for number, records in enumerate(bench.model.lists) if len(records) > 1]
    assert len(with_candidates) >= 2, "the traffic made fewer than two lists with candidates"
    first, second = with_candidates[:2]
    header_write = ring.bursts_seen + sum(len(records) for records in bench.model.lists[:first])
    candidate_write = ring.bursts_seen + sum(len(records) for records in bench.model.lists[:second]) + 1
    ring.write_faults = {header_write: (RESP_SLVERR, True), candidate_write: (RESP_DECERR, False)}
    bench.model.ring_write_error(2)

    await bench.drain_while_streaming()
    await bench.finish()
    errors = bench.env.ring_monitor.error_responses
    assert [resp for _, _, resp in errors] == [RESP_SLVERR, RESP_DECERR], f"ring error responses seen: {errors}"
    lost = [record for records in bench.driver.lists for record in records if record is LOST_RECORD]
    assert len(lost) == 1, f"{len(lost)} lost records read from the ring, one expected"
    irq_status = await bench.driver.read_value("IRQ_STATUS")
    for name in ("error", "list"):
        assert irq_status >> IRQ_BITS[name] & 1, f"IRQ_STATUS {irq_status:#x} does not show {name}"


@cocotb.test()
async def test_equal_snr_closing_order(dut):
    """Equal pulses on flat series of six trials, later trials earlier in time, so that every cluster of the list
    has one S/N and top-K keeps the first K to close whatever their times of arrival."""
    bench = Bench(dut, seed=97)
    await bench.start(beams=1, thresholds={"FLOOR": 4})
    build = bench.build
    flat = Traffic(build, 97, beams=1, noise_sigma=0.0)
    pulse_trials = (0, 3, 6, 9, 12, 15)
    await bench.enable()

    # Arrivals a multiple of the deepest level's bin apart, all clear of the block end, so every level sees the
    # same bins and no cluster is carried
    blocks = []
    for period in range(4):
        blocks_of_period = flat.block_set(period, 0, offset=100.0)
        if period == 3:
            index = flat.period_index(period)
            for number, trial in enumerate(pulse_trials):
                arrival = 96.0 - (1 << (build.levels - 1)) * number
                pulse = Pulse(0, trial, index, arrival, 0, 0, 0, 40.0)
                block = blocks_of_period[trial]
                block.samples = quantize(block.samples + pulse_samples(build.block, pulse, build.taus, 4.0))
                block.pulses = [pulse]
        blocks += blocks_of_period
    await bench.run(blocks)
    await bench.finish()

    lists = [records for records in bench.model.lists if decode_header(records[0])["index"] ==
             flat.period_index(3) and not decode_header(records[0])["flush"]]
    assert len(lists) == 1, f"{len(lists)} lists of the pulse period"
    header = decode_header(lists[0][0])
    kept = [decode_candidate(record) for record in lists[0][1:]]
    assert header["closed"] == len(pulse_trials) and header["discarded"] == len(pulse_trials) - build.K, \
        f"{header['closed']} clusters closed and {header['discarded']} discarded, expected one a pulse"
    assert len({fields["snr"] for fields in kept}) == 1, f"the kept S/N differ: {[f['snr'] for f in kept]}"
    assert [fields["trial"] for fields in kept] == list(pulse_trials[:build.K]), \
        f"kept trials {[fields['trial'] for fields in kept]}, expected the first {build.K} to close"
