"""Context records that come back torn, from another series, changed in memory, or with a read or write error."""

import cocotb

from mfb_bench import CTX_BASE, Bench
from mfb_ctx_mem import RESP_DECERR, RESP_SLVERR
from mfb_ctx_record import (BEAT_BYTES, CRC_CHECK_VALUE, RECORD_BEATS, RECORD_BYTES, check_word, crc32_mpeg2,
                            record_crc, sequence)
from mfb_driver import IRQ_BITS
from mfb_model.records import CONTEXT_FRAME_FIELDS, decode_context_frame, replace
from mfb_stimulus import Pulse, Traffic, directed_pulses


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
        beat = memory.read_word(trailer)
        sequence = decode_context_frame(beat)["sequence"]
        memory.write_word(trailer, replace(CONTEXT_FRAME_FIELDS, beat, sequence=sequence ^ 1))

    def rename():
        beat = memory.read_word(base[foreign])
        series = decode_context_frame(beat)["series"]
        memory.write_word(base[foreign], replace(CONTEXT_FRAME_FIELDS, beat, series=series ^ 1))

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


def check_error_flag(bench, irq_status):
    seen = irq_status >> IRQ_BITS["error"] & 1
    expected = bench.model.irq_status >> IRQ_BITS["error"] & 1
    assert seen == expected, f"IRQ_STATUS.error is {seen}, the model has {expected}"


def record_beats(memory, address):
    return [memory.read_word(address + BEAT_BYTES * beat) for beat in range(RECORD_BEATS)]


@cocotb.test()
async def test_record_check_word(dut):
    """Every record written carries the CRC of its beats 0 to 62, and its sequence counts up from 0.

    The bench checks the layout and check word of every record written in every top-level test, and this case
    makes sure that the check saw every writeback.
    """
    seed = 404
    trials = 8
    bench = Bench(dut, seed=seed)
    await bench.start(trials=trials)
    build = bench.build
    memory = bench.env.ctx_mem
    traffic = Traffic(build, seed, trials=trials)
    assert crc32_mpeg2(b"123456789") == CRC_CHECK_VALUE, "the CRC does not give the specification's check value"

    # sequence numbers of each record's writebacks, in order
    sequences = {}

    def collect(address):
        sequences.setdefault(address, []).append(sequence(memory.last_write[address]))
    memory.after_write.append(collect)

    await bench.enable()
    await bench.run(traffic.periods(3, lambda period, beam: directed_pulses(traffic, period, beam)))
    await bench.finish()
    writes = len(memory.write_bursts)
    assert memory.writes_checked == writes, f"{memory.writes_checked} of {writes} writebacks checked"
    assert len(sequences) == build.beams * trials, f"records of {len(sequences)} series written"
    for address, seen in sorted(sequences.items()):
        assert seen == list(range(len(seen))), f"record at {address:#x} written with sequences {seen}"
    bench.env.log.info("checked %d records of %d series", writes, len(sequences))


@cocotb.test()
async def test_write_error_mixed_record(dut):
    """A writeback with an error that keeps the new beats 0 and 63 but old beats between them makes a seed block."""
    seed = 405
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
        return [Pulse(beam, trial, traffic.period_index(period), 90.5 + 5 * period, 1, 0, 0, 30.0)
                for trial in (2, 5)]

    # series -> (response, beats kept from the old record); beat 1 always changes, beat 9 holds filter history
    faults = {2: (RESP_SLVERR, {9}), build.trials + 5: (RESP_DECERR, {1, 30, 40})}
    mixed = {}

    def arm(series, response, old_beats):
        address = CTX_BASE + RECORD_BYTES * series

        def inject():
            memory.write_faults[address] = (response, set(range(RECORD_BEATS)) - old_beats)

        def inspect():
            written = memory.last_write[address]
            kept = record_beats(memory, address)
            mixed[series] = {
                "framing": kept[0] == written[0] and kept[-1] == written[-1],
                "old": any(kept[beat] != written[beat] for beat in old_beats),
                "check": record_crc(kept) != check_word(kept),
            }
        return [corrupt_after_writeback(memory, address, 1, inject),
                corrupt_after_writeback(memory, address, 2, inspect)]

    hooks = [hook for series, (response, old_beats) in faults.items() for hook in arm(series, response, old_beats)]
    bench.send(traffic.periods(2, pulses))
    for series in faults:
        bench.model.context_write_error(series, "torn")
    bench.send([block for period in (2, 3) for beam in range(build.beams)
                for block in traffic.block_set(period, beam, pulses(period, beam))])
    await bench.drain_while_streaming()
    counters = await bench.finish()

    assert all(hook["writes"] >= 2 for hook in hooks), "a record with an injected error was never written back twice"
    assert not memory.write_faults, f"injected write errors never used: {sorted(memory.write_faults)}"
    for series, outcome in sorted(mixed.items()):
        assert outcome["framing"], f"series {series}: the new beats 0 and 63 did not land"
        assert outcome["old"], f"series {series}: the kept old beats equal the new ones, so the record is whole"
        assert outcome["check"], f"series {series}: the mixed record's CRC equals its check word"
    seeds = build.beams * trials
    assert counters["CNT_CTX_ABSENT"] == seeds + len(faults), \
        f"CNT_CTX_ABSENT is {counters['CNT_CTX_ABSENT']}, expected {seeds} first blocks and {len(faults)} mixed records"
    assert counters["CNT_CTX_ERR"] == len(faults), f"CNT_CTX_ERR is {counters['CNT_CTX_ERR']}"
    assert counters["CNT_GAP"] == 0, f"CNT_GAP is {counters['CNT_GAP']}, a mixed record must not pass as a gap"
    check_error_flag(bench, await bench.driver.read_value("IRQ_STATUS"))


@cocotb.test()
async def test_flipped_record_bit(dut):
    """One bit flipped in a stored record between two blocks of its series makes the second a seed block."""
    seed = 406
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
        return [Pulse(beam, trial, traffic.period_index(period), 110.5 + 4 * period, 0, 1, 0, 28.0)
                for trial in (1, 3, 6)]

    # series -> (beat, bit): filter history, peak look-back, an unused beat and the check word itself
    flips = {1: (9, 77), 3: (33, 5), build.trials + 1: (60, 100), build.trials + 6: (63, 64 + 13)}
    hooks = []
    for series, (beat, bit) in flips.items():
        address = CTX_BASE + RECORD_BYTES * series + BEAT_BYTES * beat

        def flip(address=address, bit=bit):
            memory.write_word(address, memory.read_word(address) ^ (1 << bit))
        hooks.append(corrupt_after_writeback(memory, CTX_BASE + RECORD_BYTES * series, 2, flip))

    bench.send(traffic.periods(2, pulses))
    for series in flips:
        bench.model.invalidate_context(series)
    bench.send([block for period in (2, 3) for beam in range(build.beams)
                for block in traffic.block_set(period, beam, pulses(period, beam))])
    await bench.drain_while_streaming()
    counters = await bench.finish()

    assert all(hook["writes"] >= 3 for hook in hooks), "a flipped record was never read back and written again"
    seeds = build.beams * trials
    assert counters["CNT_CTX_ABSENT"] == seeds + len(flips), \
        f"CNT_CTX_ABSENT is {counters['CNT_CTX_ABSENT']}, expected {seeds} first blocks and {len(flips)} flipped records"
    assert counters["CNT_CTX_ERR"] == 0, f"CNT_CTX_ERR is {counters['CNT_CTX_ERR']} with no bus error"
    check_error_flag(bench, await bench.driver.read_value("IRQ_STATUS"))
