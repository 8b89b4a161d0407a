"""Top-level traffic tests on the small build, compared record for record with the model."""

import cocotb

from mfb_bench import Bench
from mfb_driver import CTRL_ENABLE, STATUS_BANK, STATUS_SWAP_PENDING
from mfb_stimulus import Pulse, Traffic


def directed_pulses(traffic, period, beam):
    """One pulse swept over three adjacent trials, moving through levels, widths and tau states."""
    build = traffic.build
    if period == 0:
        return []
    level = (period + beam) % build.levels
    scale = 1 << level
    trial = (5 * period + 7 * beam) % (traffic.trials - 2) + 1
    arrival = build.taps * scale + ((37 * period + 11 * beam) % max(1, build.block - 2 * build.taps * scale))
    arrival += (period % 4) / 4.0
    width = period % 2
    tau_state = (period // 2) % len(build.taus)
    index = traffic.period_index(period)
    return [Pulse(beam, trial + step, index, arrival, level, width, tau_state, snr)
            for step, snr in ((-1, 14.0), (0, 30.0), (1, 16.0))]


async def run_pulses(dut, seed, periods, pulses_for, **options):
    bench = Bench(dut, seed=seed, **options)
    await bench.start()
    traffic = Traffic(bench.build, seed)
    await bench.enable()
    await bench.run(traffic.periods(periods, lambda period, beam: pulses_for(traffic, period, beam)))
    await bench.finish()
    return bench


@cocotb.test()
async def test_directed_pulses(dut):
    """White noise over all series for four block periods with swept pulses, backpressure on every port."""
    bench = await run_pulses(dut, 11, 4, directed_pulses)
    assert bench.model.counters["CNT_CAND"] > 0, "the directed pulses produced no candidate in the model"


async def run_random_pulses(dut, seed):
    bench = Bench(dut, seed=seed, stream_pause=0.4, memory_ready=0.6, trigger_ready=0.5, axil_pause=0.4)
    await bench.start()
    traffic = Traffic(bench.build, seed)
    await bench.enable()
    blocks = []
    for period in range(4):
        order = [1, 0] if (period + seed) % 2 else [0, 1]
        for beam in order:
            pulses = traffic.random_pulses(period, beam, 3) if period else []
            blocks += traffic.block_set(period, beam, pulses)
    bench.trigger_drops_allowed = True
    await bench.run(blocks)
    await bench.finish()


@cocotb.test()
async def test_random_pulses_seed21(dut):
    """Random pulses, heavier backpressure and a changing beam order."""
    await run_random_pulses(dut, 21)


@cocotb.test()
async def test_random_pulses_seed22(dut):
    """The same on another seed."""
    await run_random_pulses(dut, 22)


@cocotb.test()
async def test_single_series(dut):
    """One active series over several blocks, which forces the context read-after-write wait."""
    bench = Bench(dut, seed=31, ctx_latency=100)
    await bench.start(beams=1, trials=1)
    traffic = Traffic(bench.build, 31, beams=1, trials=1)
    await bench.enable()
    blocks = []
    for period in range(6):
        pulses = [Pulse(0, 0, traffic.period_index(period), 100.5 + 10 * period, period % 2, 0, 0, 25.0)] \
            if period else []
        blocks += traffic.block_set(period, 0, pulses)
    await bench.run(blocks)
    counters = await bench.finish()
    assert counters["CNT_GAP"] == 0, f"{counters['CNT_GAP']} gaps counted for one continuous series"
    assert counters["CNT_BLOCK"] == 6, f"CNT_BLOCK is {counters['CNT_BLOCK']} after 6 blocks"
    reads = [address for _, address, _ in bench.env.ctx_mem.read_bursts]
    assert len(reads) == 6, f"{len(reads)} context reads for 6 blocks"


@cocotb.test()
async def test_sample_index_gap(dut):
    """Beam 0 skips a block period, so every series of it has a gap, with a pulse rising at the old block end."""
    bench = Bench(dut, seed=41)
    await bench.start()
    build = bench.build
    traffic = Traffic(build, 41)
    await bench.enable()
    rising = [Pulse(0, 4, traffic.period_index(1), build.block - 1.5, 0, 0, 0, 40.0)]
    blocks = []
    for period in range(5):
        for beam in range(build.beams):
            if beam == 0 and period == 2:
                continue
            pulses = rising if period == 1 else directed_pulses(traffic, period, beam) if period == 4 else []
            blocks += traffic.block_set(period, beam, pulses)
    await bench.run(blocks)
    counters = await bench.finish()
    assert counters["CNT_GAP"] == bench.trials, f"CNT_GAP is {counters['CNT_GAP']}, one beam of gaps expected"
    gap_lists = [records for records in bench.driver.lists if (records[0] >> 128) & 1]
    assert gap_lists, "no list carries the gap flag"


@cocotb.test()
async def test_bank_swap_under_traffic(dut):
    """Swap to a bank with other thresholds and group delays between two block sets, with a last-sample peak."""
    bench = Bench(dut, seed=51)
    await bench.start()
    build = bench.build
    driver = bench.driver
    traffic = Traffic(build, 51)
    await bench.enable()

    def last_sample_pulse(period, beam):
        return [Pulse(beam, 6, traffic.period_index(period), build.block - 1.0, 0, 0, 0, 35.0)]

    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    blocks += traffic.block_set(1, 0, last_sample_pulse(1, 0)) + traffic.block_set(1, 1, last_sample_pulse(1, 1))
    await bench.run(blocks)
    await bench.env.wait_cycles(200)

    # new thresholds and group delays in the inactive bank, then the swap
    status = await driver.read_value("STATUS")
    old_bank = (status & STATUS_BANK) >> 1
    await driver.load_thresholds(1 - old_bank, {"DET": 0x00C00, "TRIG": 0x01000, "LINK": 24})
    shifted = [gd + 16 for gd in bench.group_delays]
    await driver.load_coefficients(bench.coefficients, shifted)
    await driver.write("CTRL", CTRL_ENABLE | 2)
    status = await driver.read_value("STATUS")
    assert (status & STATUS_BANK) >> 1 == 1 - old_bank, f"STATUS {status:#x}: new block sets still use the old bank"
    if status & STATUS_SWAP_PENDING:
        await driver.write("DET0", 0x00B00, mirror=False, expect=2)
        await driver.write(0x400, 0, mirror=False, expect=2)

    blocks = []
    for period in (2, 3):
        for beam in range(build.beams):
            blocks += traffic.block_set(period, beam, directed_pulses(traffic, period, beam))
    await bench.run(blocks)
    await bench.finish()
    banks = {(records[0] >> 131) & 1 for records in bench.driver.lists}
    assert banks == {0, 1}, f"lists used banks {banks}, both expected"


@cocotb.test()
async def test_full_ring_trigger_stall(dut):
    """A small ring left full while the trigger stream is stalled, then recovery."""
    bench = Bench(dut, seed=61, trigger_ready=0.0)
    await bench.start(ring_size=6, thresholds={"TRIG": 0x00C00})
    build = bench.build
    traffic = Traffic(build, 61)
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
    await bench.start()
    build = bench.build
    traffic = Traffic(build, 71)
    await bench.enable()
    level = build.levels - 1
    arrival = build.block - 0.25 * (1 << level)
    straddle = []
    for beam in range(build.beams):
        for trial in (8, 9):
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
        hits = [record for records in bench.driver.lists for record in records[1:]
                if (record >> 114) & 0x7 == beam and abs((record & ((1 << 64) - 1)) - centre) < reach
                and ((record >> 144) & 0x3FF) <= 9 and ((record >> 154) & 0x3FF) >= 8]
        assert len(hits) == 1, f"beam {beam}: the straddling pulse was reported {len(hits)} times"


@cocotb.test()
async def test_candidate_storm(dut):
    """A detection threshold of 1.0 makes noise peaks on a large share of samples, with many merges."""
    bench = Bench(dut, seed=81)
    await bench.start(thresholds={"DET": 0x00100, "TRIG": 0x01800})
    traffic = Traffic(bench.build, 81)
    await bench.enable()
    await bench.run(traffic.periods(3, lambda period, beam: directed_pulses(traffic, period, beam)))
    await bench.finish()
    blocks = bench.model.counters["CNT_BLOCK"]
    assert bench.model.counters["CNT_CAND"] > 20 * blocks, "the storm produced too few candidates to matter"


@cocotb.test()
async def test_constant_input(dut):
    """Constant series drive sigma to its floor, and a pulse on one saturates its S/N as the model does."""
    bench = Bench(dut, seed=91)
    await bench.start(thresholds={"FLOOR": 4})
    build = bench.build
    flat = Traffic(build, 91, beams=1, noise_sigma=0.0)
    noisy = Traffic(build, 92)
    await bench.enable()
    blocks = []
    for period in range(4):
        index = flat.period_index(period)
        pulses = [Pulse(0, 3, index, 150.0, 1, 0, 0, 2.0)] if period == 3 else []
        flat_set = flat.block_set(period, 0, pulses, offset=100.0)
        blocks += flat_set + noisy.block_set(period, 1, directed_pulses(noisy, period, 1))
    await bench.run(blocks)
    await bench.finish()
