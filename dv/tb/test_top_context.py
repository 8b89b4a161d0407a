"""Context records that come back torn, from another series, or with a read or write error."""

import cocotb

from mfb_bench import CTX_BASE, Bench
from mfb_ctx_mem import RESP_DECERR, RESP_SLVERR
from mfb_driver import IRQ_BITS
from mfb_stimulus import Pulse, Traffic

RECORD_BYTES = 1024
BEAT_BYTES = 16
RECORD_BEATS = RECORD_BYTES // BEAT_BYTES


def corrupt_after_writeback(memory, address, count, action):
    """Call action once the count-th writeback of the record at address has its response."""
    seen = {"writes": 0}

    def hook(burst_address):
        if burst_address != address:
            return
        seen["writes"] += 1
        if seen["writes"] == count:
            action()
    memory.after_write.append(hook)
    return seen


@cocotb.test()
async def test_bad_records(dut):
    """A torn sequence, a foreign series number and a read error each make a record absent, counted."""
    seed = 401
    bench = Bench(dut, seed=seed)
    await bench.start()
    build = bench.build
    memory = bench.env.ctx_mem
    traffic = Traffic(build, seed)
    await bench.enable()

    def pulses(period, beam):
        if period == 0:
            return []
        return [Pulse(beam, trial, traffic.period_index(period), 120.5, 1, 0, 0, 30.0) for trial in (2, 5, 9)]

    torn, foreign, unreadable = 2, 5, build.trials + 9
    base = {series: CTX_BASE + RECORD_BYTES * series for series in (torn, foreign, unreadable)}

    def tear():
        trailer = base[torn] + 63 * BEAT_BYTES
        memory.write_word(trailer, memory.read_word(trailer) ^ (1 << 32))

    def rename():
        memory.write_word(base[foreign], memory.read_word(base[foreign]) ^ 1)

    def fail_read():
        memory.read_error_addresses.add(base[unreadable] + 5 * BEAT_BYTES)

    hooks = [corrupt_after_writeback(memory, base[torn], 2, tear),
             corrupt_after_writeback(memory, base[foreign], 2, rename),
             corrupt_after_writeback(memory, base[unreadable], 2, fail_read)]

    bench.send(traffic.periods(2, pulses))
    bench.model.invalidate_context(torn)
    bench.model.invalidate_context(foreign)
    bench.model.invalidate_context(unreadable, error=True)
    bench.send([block for period in (2, 3) for beam in range(build.beams)
                for block in traffic.block_set(period, beam, pulses(period, beam))])
    await bench.drain_while_streaming()
    counters = await bench.finish()

    assert all(hook["writes"] >= 2 for hook in hooks), "a corrupted record was never written back twice"
    seeds = build.beams * build.trials
    assert counters["CNT_CTX_ABSENT"] == seeds + 3, \
        f"CNT_CTX_ABSENT is {counters['CNT_CTX_ABSENT']}, expected {seeds} first blocks and 3 bad records"
    assert counters["CNT_CTX_ERR"] == 1, f"CNT_CTX_ERR is {counters['CNT_CTX_ERR']} after one read error"


def arm_after_first_writeback(memory, address, response, landed):
    """Give the second writeback of the record at address an error response, with only its first beats landing."""
    def arm():
        memory.write_faults[address] = (response, landed)
    return corrupt_after_writeback(memory, address, 1, arm)


@cocotb.test()
async def test_write_errors(dut):
    """Writebacks answered SLVERR or DECERR leave the whole, the old or half of the new record, as the memory kept."""
    seed = 402
    trials = 8
    bench = Bench(dut, seed=seed)
    await bench.start(trials=trials)
    build = bench.build
    memory = bench.env.ctx_mem
    traffic = Traffic(build, seed, trials=trials)
    await bench.enable()

    def pulses(period, beam):
        if period == 0:
            return []
        return [Pulse(beam, trial, traffic.period_index(period), 100.5 + 6 * period, 1, 0, 0, 30.0)
                for trial in (1, 4, 6)]

    # series -> (response, beats that land, what the memory keeps)
    faults = {1: (RESP_SLVERR, RECORD_BEATS, "new"),
              4: (RESP_DECERR, 0, "old"),
              build.trials + 6: (RESP_SLVERR, RECORD_BEATS // 2, "torn")}
    hooks = [arm_after_first_writeback(memory, CTX_BASE + RECORD_BYTES * series, response, landed)
             for series, (response, landed, _) in faults.items()]

    bench.send(traffic.periods(2, pulses))
    for series, (_, _, kept) in faults.items():
        bench.model.context_write_error(series, kept)
    bench.send([block for period in (2, 3) for beam in range(build.beams)
                for block in traffic.block_set(period, beam, pulses(period, beam))])
    await bench.drain_while_streaming()
    counters = await bench.finish()

    assert all(hook["writes"] >= 2 for hook in hooks), "a record with an injected error was never written back twice"
    assert not memory.write_faults, f"injected write errors never used: {sorted(memory.write_faults)}"
    assert counters["CNT_CTX_ERR"] == 3, f"CNT_CTX_ERR is {counters['CNT_CTX_ERR']} after three write errors"
    assert counters["CNT_GAP"] == 1, f"CNT_GAP is {counters['CNT_GAP']}, the old record kept should give one gap"
    seeds = build.beams * trials
    assert counters["CNT_CTX_ABSENT"] == seeds + 1, \
        f"CNT_CTX_ABSENT is {counters['CNT_CTX_ABSENT']}, expected {seeds} first blocks and the torn record"
    irq_status = await bench.driver.read_value("IRQ_STATUS")
    assert irq_status >> IRQ_BITS["error"] & 1, f"IRQ_STATUS {irq_status:#x} does not show the write errors"


@cocotb.test()
async def test_write_error_single_series(dut):
    """With one active series the next fetch waits for the writeback, and an error response ends that wait."""
    seed = 403
    bench = Bench(dut, seed=seed, ctx_latency=60)
    await bench.start(beams=1, trials=1)
    memory = bench.env.ctx_mem
    traffic = Traffic(bench.build, seed, beams=1, trials=1)
    await bench.enable()
    arm_after_first_writeback(memory, CTX_BASE, RESP_DECERR, 0)
    blocks = []
    for period in range(4):
        pulses = [Pulse(0, 0, traffic.period_index(period), 80.5 + 20 * period, 0, 0, 0, 25.0)] if period else []
        blocks += traffic.block_set(period, 0, pulses)
    bench.send(blocks[:2])
    bench.model.context_write_error(0, "old")
    bench.send(blocks[2:])
    await bench.drain_while_streaming()
    counters = await bench.finish()
    assert not memory.write_faults, "the injected write error was never used"
    assert counters["CNT_CTX_ERR"] == 1, f"CNT_CTX_ERR is {counters['CNT_CTX_ERR']} after one write error"
    assert counters["CNT_GAP"] == 1, f"CNT_GAP is {counters['CNT_GAP']}, the old record kept should give one gap"
