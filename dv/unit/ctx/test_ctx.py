"""Context manager unit tests."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from ctx_bench import (BEATS, BLOCK, MAGIC, VERDICT_CONT, VERDICT_GAP, VERDICT_SEED, WATCHDOG_CYCLES, CtxBench,
                       Series, frame_word, record_check, seal, stored_check)
from mfb_model.records import CONTEXT_FRAME_FIELDS, context_time, decode_context_frame, field_width, replace


def verdicts_of(bench, series):
    return [verdict for number, verdict in bench.started if number == series]


async def run_blocks(bench, series_list, blocks):
    bench.queue_blocks(series_list, blocks)
    await bench.drain()


@cocotb.test()
async def test_single_series_blocks(dut):
    """One active series: every block waits for the previous writeback and follows on without a gap."""
    bench = CtxBench(dut, seed=11)
    bench.set_pauses(read=0.3, write=0.3, response=0.3, hold=(1, 6))
    await bench.start()
    series = Series(0, 0, 0x1000)
    await run_blocks(bench, [series], 6)
    assert verdicts_of(bench, series.number) == [VERDICT_SEED] + [VERDICT_CONT] * 5, bench.started
    assert len(bench.written) == 6
    bench.finish()


@cocotb.test()
async def test_next_header_during_load(dut):
    """One series whose next header arrives while its record is still loading (model case M1)."""
    bench = CtxBench(dut, seed=12)
    bench.set_pauses(read=0.7, hold=(2, 10))
    bench.series_length = (5, 20)
    await bench.start()
    series = Series(1, 3, 0x40_0000)
    await run_blocks(bench, [series], 5)
    assert verdicts_of(bench, series.number) == [VERDICT_SEED] + [VERDICT_CONT] * 4, bench.started
    bench.finish()


@cocotb.test()
async def test_late_write_response(dut):
    """Write responses held back while reads run fast, for one and for two series (model case M2)."""
    bench = CtxBench(dut, seed=13)
    bench.set_pauses(response=0.9, hold=(20, 60))
    bench.series_length = (10, 40)
    await bench.start()
    lone = Series(0, 5, 0)
    await run_blocks(bench, [lone], 3)
    pair = [Series(1, 0, 0x200), Series(1, 1, 0x200)]
    await run_blocks(bench, pair, 4)
    assert verdicts_of(bench, lone.number) == [VERDICT_SEED] + [VERDICT_CONT] * 2
    for series in pair:
        assert verdicts_of(bench, series.number) == [VERDICT_SEED] + [VERDICT_CONT] * 3
    bench.finish()


@cocotb.test()
async def test_two_series_late_retire(dut):
    """The normalizer retires long after the next series started, and its late state is written back (M4)."""
    bench = CtxBench(dut, seed=14)
    bench.set_pauses(read=0.2, write=0.2, response=0.2, hold=(1, 4))
    bench.series_length = (80, 120)
    bench.norm_tail = (150, 300)
    await bench.start()
    pair = [Series(0, 7, 0x8000), Series(0, 8, 0x8000)]
    await run_blocks(bench, pair, 5)
    for series in pair:
        assert verdicts_of(bench, series.number) == [VERDICT_SEED] + [VERDICT_CONT] * 4
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Several series with random latency and backpressure on every channel and a stalling scheduler."""
    bench = CtxBench(dut, seed=15)
    bench.set_pauses(read=0.4, read_address=0.3, write=0.4, write_address=0.3, response=0.4, hold=(1, 8))
    bench.series_length = (20, 150)
    bench.norm_tail = (5, 200)
    bench.header_gap = (0, 60)
    bench.ser_stall = 0.3
    await bench.start()
    group = [Series(0, trial, 0x10_0000) for trial in range(4)]
    await run_blocks(bench, group, 4)
    for series in group:
        assert verdicts_of(bench, series.number) == [VERDICT_SEED] + [VERDICT_CONT] * 3
    bench.finish()


@cocotb.test()
async def test_absent_records(dut):
    """Records with a wrong series number, a torn sequence, a wrong epoch or magic are absent, a good one is used."""
    bench = CtxBench(dut, seed=16)
    await bench.start()
    cases = {
        "good": Series(0, 1, 0x3000),
        "series": Series(0, 2, 0x3000),
        "torn": Series(0, 3, 0x3000),
        "epoch": Series(0, 4, 0x3000),
        "magic": Series(0, 5, 0x3000),
    }
    seqs = {name: 100 + n for n, name in enumerate(cases)}
    for name, series in cases.items():
        seq = seqs[name]
        record = bench.good_record(series.number, seq, lambda beat: (beat * 0x1111) << 8)
        # time unit state that continues into the first block
        record[1] = context_time(expected=series.index, continuous=1)
        if name == "series":
            record[0] = frame_word(series.number + 1, bench.epoch, seq, True)
            record[BEATS - 1] = frame_word(series.number + 1, bench.epoch, seq, False)
        elif name == "torn":
            record[BEATS - 1] = frame_word(series.number, bench.epoch, seq + 1, False)
        elif name == "epoch":
            record[0] = frame_word(series.number, bench.epoch ^ 1, seq, True)
        elif name == "magic":
            record[BEATS - 1] = replace(CONTEXT_FRAME_FIELDS, record[BEATS - 1], magic=0)
        # every case but its own rule is met, the check word included
        seal(record)
        bench.write_record(series.number, record)
        if name == "good":
            bench.expected_records[series.number] = record
    await run_blocks(bench, list(cases.values()), 2)
    presence = dict(bench.loads[:len(cases)])
    for name, series in cases.items():
        first = verdicts_of(bench, series.number)[0]
        if name == "good":
            assert presence[series.number] == 1 and first == VERDICT_CONT, name
        else:
            assert presence[series.number] == 0 and first == VERDICT_SEED, name
        stored = bench.read_record(series.number)
        written_seq = decode_context_frame(stored[0])["sequence"]
        expected_seq = (seqs[name] + 2) if name == "good" else 1
        assert written_seq == expected_seq, f"{name}: sequence {written_seq}, expected {expected_seq}"
        assert decode_context_frame(stored[0])["magic"] == MAGIC
    assert bench.absent_seen == 4
    bench.finish()


@cocotb.test()
async def test_error_responses(dut):
    """A read error makes the record absent, a write error leaves the old record and the next block is a gap."""
    bench = CtxBench(dut, seed=17)
    bench.set_pauses(read=0.2, write=0.2, response=0.2, hold=(1, 4))
    await bench.start()
    reader = Series(1, 9, 0x7000)
    writer = Series(1, 10, 0x7000)
    await run_blocks(bench, [reader, writer], 2)

    # a read error on the next fetch of one, a write error on the next writeback of the other
    bench.read_error_addresses.add(bench.record_address(reader.number))
    bench.write_error_addresses.add(bench.record_address(writer.number))
    await run_blocks(bench, [reader, writer], 1)
    bench.read_error_addresses.clear()
    bench.write_error_addresses.clear()
    await run_blocks(bench, [reader, writer], 1)

    assert verdicts_of(bench, reader.number) == [VERDICT_SEED, VERDICT_CONT, VERDICT_SEED, VERDICT_CONT]
    assert verdicts_of(bench, writer.number) == [VERDICT_SEED, VERDICT_CONT, VERDICT_CONT, VERDICT_GAP]
    assert bench.error_seen == 2
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset during writebacks and fetches, then traffic again from the first clock after reset."""
    bench = CtxBench(dut, seed=18)
    bench.set_pauses(read=0.3, write=0.5, response=0.5, hold=(1, 6))
    bench.series_length = (20, 60)
    await bench.start()
    group = [Series(0, trial, 0x9000) for trial in (12, 13)]
    bench.queue_blocks(group, 6)

    # wait until a writeback is on the bus, then reset
    for _ in range(100000):
        await RisingEdge(dut.clk)
        if int(dut.m_axi_ctx_wvalid.value) and len(bench.written) >= 3:
            break
        assert bench.cycle - bench.last_progress <= WATCHDOG_CYCLES, "hung before the reset"
    await ClockCycles(dut.clk, 7)
    bench.headers.clear()
    await bench.reset()

    # a header waiting in the first clock after reset
    bench.queue_blocks(group, 3)
    await FallingEdge(dut.clk)
    await bench.drain()
    assert int(dut.ctx_idle.value) == 1
    for series in group:
        after = verdicts_of(bench, series.number)[-3:]
        assert after[1:] == [VERDICT_CONT, VERDICT_CONT], after
    bench.finish()


@cocotb.test()
async def test_first_block_flag(dut):
    """The first-block flag reaches the time unit with a present record, and the sequence still counts on."""
    bench = CtxBench(dut, seed=19)
    await bench.start()
    series = Series(1, 15, 0x5_0000)
    await run_blocks(bench, [series], 2)
    series.index = (series.index + 7 * BLOCK) & ((1 << 64) - 1)
    bench.queue_blocks([series], 2, first_flag=True)
    await bench.drain()
    assert verdicts_of(bench, series.number) == [VERDICT_SEED, VERDICT_CONT, VERDICT_SEED, VERDICT_CONT]
    stored = bench.read_record(series.number)
    assert decode_context_frame(stored[0])["sequence"] == 3
    bench.finish()


def continuing_record(bench, series, seq, salt):
    """A good record whose time state continues into the series' next header."""
    record = bench.good_record(series.number, seq, lambda beat: ((beat * 0x1111) << 8) ^ (salt << 100))
    record[1] = context_time(expected=series.index, continuous=1)
    return seal(record)


@cocotb.test()
async def test_check_word(dut):
    """A good record is used, and one flipped bit in beat 30 or a wrong check word makes a record absent."""
    bench = CtxBench(dut, seed=20)
    bench.set_pauses(read=0.2, write=0.2, response=0.2, hold=(1, 4))
    await bench.start()
    cases = {
        "good": Series(1, 4, 0x2_0000),
        "flip": Series(1, 5, 0x2_0000),
        "check": Series(1, 6, 0x2_0000),
    }
    for salt, (name, series) in enumerate(cases.items()):
        record = continuing_record(bench, series, 40 + salt, salt)
        if name == "flip":
            record[30] ^= 1 << 77
        elif name == "check":
            check = decode_context_frame(record[BEATS - 1])["check"]
            top = 1 << (field_width(CONTEXT_FRAME_FIELDS, "check") - 1)
            record[BEATS - 1] = replace(CONTEXT_FRAME_FIELDS, record[BEATS - 1], check=check ^ top)
        assert (stored_check(record) == record_check(record)) == (name == "good"), name
        bench.write_record(series.number, record)
        if name == "good":
            bench.expected_records[series.number] = record
    await run_blocks(bench, list(cases.values()), 2)
    presence = dict(bench.loads[:len(cases)])
    for name, series in cases.items():
        verdicts = verdicts_of(bench, series.number)
        if name == "good":
            assert presence[series.number] == 1 and verdicts == [VERDICT_CONT] * 2, (name, verdicts)
        else:
            assert presence[series.number] == 0 and verdicts == [VERDICT_SEED, VERDICT_CONT], (name, verdicts)
    assert bench.absent_seen == 2
    assert bench.w_checked == 2 * len(cases)
    bench.finish()


@cocotb.test()
async def test_stale_beat(dut):
    """A record with one middle beat left over from the series' previous writeback is absent."""
    bench = CtxBench(dut, seed=21)
    await bench.start()
    series = Series(0, 9, 0x6_0000)
    await run_blocks(bench, [series], 1)
    older = bench.read_record(series.number)
    await run_blocks(bench, [series], 1)
    newer = bench.read_record(series.number)

    # frame words and check word of the newer writeback, one filter history beat of the older one
    stale_beat = 20
    assert older[stale_beat] != newer[stale_beat]
    mixed = list(newer)
    mixed[stale_beat] = older[stale_beat]
    assert stored_check(mixed) != record_check(mixed)
    bench.write_record(series.number, mixed)
    bench.expected_records[series.number] = mixed

    await run_blocks(bench, [series], 2)
    assert verdicts_of(bench, series.number) == [VERDICT_SEED, VERDICT_CONT, VERDICT_SEED, VERDICT_CONT]
    assert [present for number, present in bench.loads] == [0, 1, 0, 1]
    assert bench.absent_seen == 2
    stored = bench.read_record(series.number)
    assert decode_context_frame(stored[0])["sequence"] == 1
    bench.finish()


@cocotb.test()
async def test_written_check_word(dut):
    """Every writeback's last beat carries the CRC of the beats 0 to 62 as they were written."""
    bench = CtxBench(dut, seed=22)
    bench.set_pauses(read=0.3, write=0.5, response=0.3, hold=(1, 6))
    bench.series_length = (20, 80)
    await bench.start()
    group = [Series(1, trial, 0x1_0000) for trial in range(3)]
    await run_blocks(bench, group, 3)
    assert bench.w_checked == 9 and len(bench.written) == 9
    for series in group:
        stored = bench.read_record(series.number)
        assert stored_check(stored) == record_check(stored), series.number
        assert verdicts_of(bench, series.number) == [VERDICT_SEED] + [VERDICT_CONT] * 2
    bench.finish()
