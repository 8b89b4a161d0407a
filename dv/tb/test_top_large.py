"""Large build: short traffic on a few series, and the series-block throughput at 100 cycles of memory latency."""

import cocotb

from mfb_bench import Bench
from mfb_stimulus import Pulse, Traffic

CLOCKS_PER_SERIES_BLOCK_TARGET = 2100
SLOTS_PER_SERIES_BLOCK = 2016
THROUGHPUT_SERIES = 8
SINGLE_SERIES_BLOCKS = 8


@cocotb.test()
async def test_large_short_traffic(dut):
    """Two beams of three trials over three block periods with pulses at every level."""
    seed = 601
    bench = Bench(dut, seed=seed)
    await bench.start(beams=2, trials=3)
    build = bench.build
    assert build.name == "large", f"this test needs the large build, the block reports {build.name}"
    traffic = Traffic(build, seed, beams=2, trials=3)
    await bench.enable()

    def pulses(period, beam):
        if period == 0:
            return []
        index = traffic.period_index(period)
        return [Pulse(beam, trial, index, 200.0 + 97 * level + 0.25 * trial, level, level & 1,
                      (level + trial) % len(build.taus), 25.0)
                for level in range(0, build.levels, 2) for trial in (1,)]

    await bench.run(traffic.periods(3, pulses))
    await bench.finish()
    assert bench.model.counters["CNT_CAND"] > 0, "the pulses produced no candidate in the model"


@cocotb.test()
async def test_large_throughput(dut):
    """Clocks between the header beats of series i and i + 8 of one beam, at 100 cycles of context latency."""
    seed = 611
    trials = THROUGHPUT_SERIES + 2
    bench = Bench(dut, seed=seed, ctx_latency=100, stream_pause=0.0, memory_ready=1.0, trigger_ready=1.0)
    await bench.start(beams=1, trials=trials)
    build = bench.build
    traffic = Traffic(build, seed, beams=1, trials=trials)
    await bench.enable()

    # The first block period warms every series up, and the second is measured from its second header
    base = bench.env.beats_sent
    beats = bench.send(traffic.periods(2))
    await bench.drain_while_streaming()
    await bench.finish()

    headers = [number for number, (_, tuser, _) in enumerate(beats) if tuser & 1]
    assert len(headers) == 2 * trials, f"{len(headers)} header beats for {2 * trials} series-blocks"
    accepted = bench.env.stream_monitor.accepted
    first = base + headers[trials + 1]
    last = base + headers[trials + 1 + THROUGHPUT_SERIES]
    idle = sum(accepted[beat + 1] - accepted[beat] - 1 for beat in range(first, last))
    per_block = (accepted[last] - accepted[first]) / THROUGHPUT_SERIES
    bench.env.log.info("%d beats and %d clocks without a beat between the measured headers", last - first, idle)
    bench.env.log.info("%-56s %-10s %-10s %-10s %s", "quantity", "floor", "target", "measured", "result")
    bench.env.log.info("%-56s %-10s %-10s %-10s %s", "clocks per series-block, header to header (large build)",
                       f"{SLOTS_PER_SERIES_BLOCK:,}", f"{CLOCKS_PER_SERIES_BLOCK_TARGET:,}", f"{per_block:,.1f}",
                       "met" if per_block <= CLOCKS_PER_SERIES_BLOCK_TARGET else "MISSED")
    assert per_block >= SLOTS_PER_SERIES_BLOCK, \
        f"{per_block:.1f} clocks per series-block is below the {SLOTS_PER_SERIES_BLOCK} slots that one takes"
    assert per_block <= CLOCKS_PER_SERIES_BLOCK_TARGET, \
        f"{per_block:.1f} clocks per series-block, the target is {CLOCKS_PER_SERIES_BLOCK_TARGET}"


@cocotb.test()
async def test_large_single_series_throughput(dut):
    """Clocks per block of one active series, whose every fetch waits for the previous block's writeback."""
    seed = 621
    periods = SINGLE_SERIES_BLOCKS + 2
    bench = Bench(dut, seed=seed, ctx_latency=100, stream_pause=0.0, memory_ready=1.0, trigger_ready=1.0)
    await bench.start(beams=1, trials=1)
    build = bench.build
    env = bench.env
    traffic = Traffic(build, seed, beams=1, trials=1)
    responses = []
    env.ctx_mem.after_write.append(lambda address: responses.append(env.cycle))
    await bench.enable()

    # The first block is a seed, and the measurement starts at the second block's header
    base = env.beats_sent
    beats = bench.send(traffic.periods(periods))
    await bench.drain_while_streaming()
    await bench.finish()

    headers = [number for number, (_, tuser, _) in enumerate(beats) if tuser & 1]
    assert len(headers) == periods, f"{len(headers)} header beats for {periods} blocks"
    accepted = env.stream_monitor.accepted
    first = base + headers[1]
    last = base + headers[1 + SINGLE_SERIES_BLOCKS]
    per_block = (accepted[last] - accepted[first]) / SINGLE_SERIES_BLOCKS

    # Every fetch after the first must follow the writeback response of the block before it
    # A block flagged first may go without a fetch, so the fetches are matched to blocks from the last one back
    fetches = [cycle for cycle, _, _ in env.ctx_mem.read_bursts]
    assert periods - 1 <= len(fetches) <= periods and len(responses) == periods, \
        f"{len(fetches)} fetches and {len(responses)} writeback responses for {periods} blocks"
    skipped = periods - len(fetches)
    waits = [fetch - responses[number + skipped - 1] for number, fetch in enumerate(fetches) if number + skipped]
    assert min(waits) > 0, f"a fetch went out {-min(waits)} clocks before the previous writeback's response"

    env.log.info("fetch after the previous writeback response: %d to %d clocks", min(waits), max(waits))
    env.log.info("%-60s %-10s %-34s %-10s", "quantity", "floor", "compared with", "measured")
    env.log.info("%-60s %-10s %-34s %-10s", "clocks per series-block, one active series (large build)",
                 f"{SLOTS_PER_SERIES_BLOCK:,}", f"none given; {CLOCKS_PER_SERIES_BLOCK_TARGET:,} for 8 series",
                 f"{per_block:,.1f}")
    assert per_block >= SLOTS_PER_SERIES_BLOCK, \
        f"{per_block:.1f} clocks per series-block is below the {SLOTS_PER_SERIES_BLOCK} slots that one takes"
