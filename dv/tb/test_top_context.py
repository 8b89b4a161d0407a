"""Context records that come back torn, from another series, or with a read error."""

import cocotb

from mfb_bench import CTX_BASE, Bench
from mfb_stimulus import Pulse, Traffic

RECORD_BYTES = 1024
BEAT_BYTES = 16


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
