"""Series whose seed block is cut short, in white noise."""

import copy

import cocotb

from mfb_bench import Bench
from mfb_ctx_record import RECORD_BEATS, model_beats, sequence
from mfb_model.records import decode_context_time, decode_header
from mfb_reseed import (CONTINUOUS_VERDICT, GAP_VERDICT, SEED_VERDICT, SIGMA, arm_write_error, assert_quiet,
                        candidates_seen, log_writebacks, series_run, short_block)
from mfb_stimulus import Pulse, Traffic

TRIALS = 2
PERIODS = 4


async def short_first_block(dut, seed, beats, tlast):
    bench = Bench(dut, seed=seed, trace=True)
    await bench.start(beams=1, trials=TRIALS)
    build = bench.build
    model = bench.model
    traffic = Traffic(build, seed, beams=1, trials=TRIALS, noise_sigma=SIGMA)
    written = log_writebacks(bench)
    await bench.enable()

    # A block cut by the next header goes in one frame with it
    first = traffic.block_set(0, 0, first=False)
    first[0].data_beats = beats
    first[0].tlast = tlast
    groups = [first] if not tlast else [[block] for block in first]
    groups += [[block] for period in range(1, PERIODS) for block in traffic.block_set(period, 0, first=False)]

    # The model's record of a series after each of its blocks
    expected = {series: [] for series in range(TRIALS)}
    for group in groups:
        done = len(model.trace)
        bench.send(group)
        for entry in model.trace[done:]:
            series = entry["trial"]
            context = copy.deepcopy(model.contexts[model._record_address(series)])
            expected[series].append(model_beats(context, build))
    assert decode_context_time(expected[0][0][1])["reseed"] == 1, "the model set no reseed bit"

    await bench.drain_while_streaming()
    counters = await bench.finish()

    # Records against the model, and the sequence numbers of a series seeded once from an absent record
    for series in range(TRIALS):
        seen = written.get(series, [])
        assert len(seen) == len(expected[series]), \
            f"series {series}: {len(seen)} writebacks, expected {len(expected[series])}"
        for number, (beats_seen, beats_expected) in enumerate(zip(seen, expected[series])):
            assert sequence(beats_seen) == number, \
                f"series {series} writeback {number}: sequence {sequence(beats_seen)}, expected {number}"
            for beat, value in beats_expected.items():
                assert beats_seen[beat] == value, (f"series {series} writeback {number} beat {beat}: "
                                                   f"{beats_seen[beat]:#034x}, expected {value:#034x}")

    # White noise gives nothing, whatever the model says
    records = sum(decode_header(records[0])["count"] for records in bench.driver.lists)
    triggers = bench.env.trig_sink.triggers[bench.trigger_start:]
    assert records == 0 and not triggers, f"white noise gave {records} list records and {len(triggers)} triggers"
    assert counters["CNT_CAND"] == 0, f"white noise gave {counters['CNT_CAND']} candidates"
    assert counters["CNT_SHORT"] == 1, f"CNT_SHORT is {counters['CNT_SHORT']}, expected 1"


@cocotb.test()
async def test_seed_block_of_5_beats_by_tlast(dut):
    await short_first_block(dut, 1301, 5, tlast=True)


@cocotb.test()
async def test_seed_block_of_17_beats_by_header(dut):
    await short_first_block(dut, 1302, 17, tlast=False)


@cocotb.test()
async def test_seed_block_of_38_beats_by_tlast(dut):
    await short_first_block(dut, 1303, 38, tlast=True)


@cocotb.test()
async def test_seed_block_of_54_beats_by_header(dut):
    await short_first_block(dut, 1304, 54, tlast=False)


async def first_flag_on_short_block(dut, seed, beats, tlast):
    run = await series_run(dut, seed, TRIALS)
    run.send(run.periods(0, 3))

    # Trial 0 restarts with a short block, and its next block seeds on the whole block
    restart = run.traffic.block_set(3, 0)
    short_block(restart[0], beats, tlast, first=True)
    run.send(restart + run.periods(4, 7))
    assert run.verdicts[0] == [SEED_VERDICT] * 1 + [CONTINUOUS_VERDICT] * 2 + [SEED_VERDICT] * 2 \
        + [CONTINUOUS_VERDICT] * 2, f"the model gives trial 0 the verdicts {run.verdicts[0]}"

    await run.bench.drain_while_streaming()
    counters = await run.bench.finish()
    run.check_writebacks()
    assert run.reseed_bits(0) == [0, 0, 0, 1, 0, 0, 0], f"trial 0 wrote the reseed bits {run.reseed_bits(0)}"
    assert_quiet(run.bench, counters)
    assert counters["CNT_SHORT"] == 1, f"CNT_SHORT is {counters['CNT_SHORT']}, expected 1"
    assert counters["CNT_GAP"] == 0, f"CNT_GAP is {counters['CNT_GAP']}, expected 0"
    assert counters["CNT_CTX_ABSENT"] == TRIALS, \
        f"CNT_CTX_ABSENT is {counters['CNT_CTX_ABSENT']}, expected only the {TRIALS} first blocks"


@cocotb.test()
async def test_first_flag_on_block_of_9_beats_by_tlast(dut):
    await first_flag_on_short_block(dut, 1311, 9, tlast=True)


@cocotb.test()
async def test_first_flag_on_block_of_40_beats_by_header(dut):
    await first_flag_on_short_block(dut, 1312, 40, tlast=False)


async def short_seed_write_error(dut, seed, whole, kept, verdict):
    """A short seed block after some whole blocks whose writeback gets SLVERR, then whole blocks."""
    run = await series_run(dut, seed, TRIALS)
    landed = {"new": RECORD_BEATS, "old": 0, "torn": RECORD_BEATS // 2}[kept]
    arm_write_error(run.bench, 0, whole, landed)
    run.send(run.periods(0, whole))

    period = whole
    restart = run.traffic.block_set(period, 0, first=False if whole == 0 else None)
    short_block(restart[0], 21, tlast=False, first=whole > 0)
    run.send(restart)
    run.write_error(0, kept)
    run.send(run.periods(period + 1, period + 4))
    assert run.verdicts[0][whole + 1] == verdict, \
        f"the model gives the block after the error a {run.verdicts[0][whole + 1]}, expected a {verdict}"

    await run.bench.drain_while_streaming()
    counters = await run.bench.finish()
    assert not run.bench.env.ctx_mem.write_faults, "the write error was never given"
    run.check_writebacks()
    assert_quiet(run.bench, counters)
    absent = TRIALS + int(whole == 0 or kept == "torn")
    assert counters["CNT_CTX_ERR"] == 1, f"CNT_CTX_ERR is {counters['CNT_CTX_ERR']}, expected 1"
    assert counters["CNT_GAP"] == int(verdict == GAP_VERDICT), f"CNT_GAP is {counters['CNT_GAP']}"
    assert counters["CNT_CTX_ABSENT"] == absent, \
        f"CNT_CTX_ABSENT is {counters['CNT_CTX_ABSENT']}, expected {absent}"


@cocotb.test()
async def test_write_error_on_first_block_leaves_no_record(dut):
    await short_seed_write_error(dut, 1321, 0, "old", SEED_VERDICT)


@cocotb.test()
async def test_write_error_keeps_the_old_record(dut):
    await short_seed_write_error(dut, 1322, 3, "old", GAP_VERDICT)


@cocotb.test()
async def test_write_error_keeps_the_new_record(dut):
    await short_seed_write_error(dut, 1323, 3, "new", SEED_VERDICT)


@cocotb.test()
async def test_write_error_tears_the_record(dut):
    await short_seed_write_error(dut, 1324, 3, "torn", SEED_VERDICT)


async def two_short_seed_blocks(dut, seed, cuts):
    run = await series_run(dut, seed, TRIALS)
    traffic = run.traffic
    blocks = []
    for period, (beats, tlast) in enumerate(cuts):
        restart = traffic.block_set(period, 0, first=False)
        short_block(restart[0], beats, tlast)
        blocks += restart
    run.send(blocks + run.periods(2, 3))

    # One bright pulse on trial 0 once it has seeded
    index = traffic.period_index(4)
    pulse = Pulse(0, 0, index, 96.5, 1, 0, 0, 30.0)
    run.send(run.periods(3, 6, [pulse]))
    assert run.verdicts[0] == [SEED_VERDICT] * 3 + [CONTINUOUS_VERDICT] * 3, \
        f"the model gives trial 0 the verdicts {run.verdicts[0]}"

    await run.bench.drain_while_streaming()
    counters = await run.bench.finish()
    run.check_writebacks()
    assert run.reseed_bits(0) == [1, 1, 0, 0, 0, 0], f"trial 0 wrote the reseed bits {run.reseed_bits(0)}"
    assert counters["CNT_SHORT"] == 2, f"CNT_SHORT is {counters['CNT_SHORT']}, expected 2"
    assert counters["CNT_CTX_ABSENT"] == TRIALS, \
        f"CNT_CTX_ABSENT is {counters['CNT_CTX_ABSENT']}, expected only the {TRIALS} first blocks"

    # The pulse and nothing else, near its arrival
    found = candidates_seen(run.bench)
    assert found, "the pulse was not reported"
    for list_index, candidate in found:
        toa = candidate["toa"] / 16
        assert list_index == index and candidate["trial"] == 0 and abs(toa - index - pulse.arrival) <= 2, \
            f"candidate in trial {candidate['trial']} at ToA {toa} of the list at {list_index}, away from the pulse"
    assert max(candidate["snr"] for _, candidate in found) >= 15 * 256, "the pulse is reported below S/N 15"


@cocotb.test()
async def test_two_short_seed_blocks_by_tlast_then_header(dut):
    await two_short_seed_blocks(dut, 1331, [(6, True), (33, False)])


@cocotb.test()
async def test_two_short_seed_blocks_by_header_then_tlast(dut):
    await two_short_seed_blocks(dut, 1332, [(12, False), (50, True)])
