"""A series whose first block is cut short, in white noise with no pulse."""

import copy

import cocotb

from mfb_bench import CTX_BASE, Bench
from mfb_ctx_record import RECORD_BYTES, model_beats, sequence
from mfb_model.records import decode_context_time, decode_header
from mfb_stimulus import Traffic

TRIALS = 2
SIGMA = 100.0
PERIODS = 4


def log_writebacks(bench):
    """Every record the block writes, by series, in write order."""
    memory = bench.env.ctx_mem
    check = memory.write_check
    written = {}

    def logged(address, beats):
        written.setdefault((address - CTX_BASE) // RECORD_BYTES, []).append(list(beats))
        return check(address, beats)
    memory.write_check = logged
    return written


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
