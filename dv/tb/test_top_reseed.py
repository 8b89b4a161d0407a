"""Series whose seed block is cut short, in white noise."""

import copy

import cocotb

from mfb_bench import CTX_BASE, Bench
from mfb_ctx_mem import RESP_SLVERR
from mfb_ctx_record import RECORD_BEATS, RECORD_BYTES, model_beats, sequence
from mfb_model.records import decode_candidate, decode_context_time, decode_header
from mfb_stimulus import Pulse, Traffic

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


# Series that seed again later in their life

SEED_VERDICT = "seed"
GAP_VERDICT = "gap"
CONTINUOUS_VERDICT = "continuous"


class SeriesRun:
    def __init__(self, bench, traffic, written):
        self.bench = bench
        self.traffic = traffic
        self.written = written
        self.expected = {series: [] for series in range(TRIALS)}
        self.verdicts = {series: [] for series in range(TRIALS)}
        # What the memory keeps of each writeback: "new", "old" or "torn"
        self.kept = {series: [] for series in range(TRIALS)}

    def send(self, blocks):
        """Send blocks, a block cut by the next header in one frame with it, and note the model's records."""
        model = self.bench.model
        group = []
        for block in blocks:
            group.append(block)
            if block.tlast or block.data_beats is None:
                done = len(model.trace)
                self.bench.send(group)
                for entry in model.trace[done:]:
                    series = entry["trial"]
                    context = copy.deepcopy(model.contexts[model._record_address(series)])
                    self.expected[series].append(model_beats(context, self.bench.build))
                    self.verdicts[series].append(entry["verdict"])
                    self.kept[series].append("new")
                group = []
        assert not group, "the last block is cut by a header that never comes"

    def periods(self, first, last, pulses=()):
        blocks = []
        for period in range(first, last):
            blocks += self.traffic.block_set(period, 0, [pulse for pulse in pulses
                                                         if pulse.index == self.traffic.period_index(period)])
        return blocks

    def write_error(self, series, kept):
        """The series' last writeback ends with SLVERR, and the memory keeps the new, old or a torn record."""
        self.bench.model.context_write_error(series, kept)
        self.kept[series][-1] = kept

    def sequences(self, series):
        """Sequence numbers of the series' writebacks, each one more than the record read or 0 when absent."""
        numbers = []
        stored = None
        for kept in self.kept[series]:
            number = 0 if stored is None else (stored + 1) & 0xFFFF
            numbers.append(number)
            if kept == "new":
                stored = number
            elif kept == "torn":
                stored = None
        return numbers

    def check_writebacks(self):
        for series in range(TRIALS):
            seen = self.written.get(series, [])
            expected = self.expected[series]
            assert len(seen) == len(expected), \
                f"series {series}: {len(seen)} writebacks, expected {len(expected)}"
            numbers = self.sequences(series)
            for number, (beats_seen, beats_expected) in enumerate(zip(seen, expected)):
                assert sequence(beats_seen) == numbers[number], (f"series {series} writeback {number}: sequence "
                                                                 f"{sequence(beats_seen)}, expected {numbers[number]}")
                for beat, value in beats_expected.items():
                    assert beats_seen[beat] == value, (f"series {series} writeback {number} beat {beat}: "
                                                       f"{beats_seen[beat]:#034x}, expected {value:#034x}")

    def reseed_bits(self, series):
        return [decode_context_time(beats[1])["reseed"] for beats in self.written.get(series, [])]


async def series_run(dut, seed):
    bench = Bench(dut, seed=seed, trace=True)
    await bench.start(beams=1, trials=TRIALS)
    traffic = Traffic(bench.build, seed, beams=1, trials=TRIALS, noise_sigma=SIGMA)
    run = SeriesRun(bench, traffic, log_writebacks(bench))
    await bench.enable()
    return run


def arm_write_error(bench, series, writebacks, landed):
    """Answer the series' writeback after the given number of good ones with SLVERR, landing the beats given."""
    memory = bench.env.ctx_mem
    address = CTX_BASE + RECORD_BYTES * series
    if writebacks == 0:
        memory.write_faults[address] = (RESP_SLVERR, landed)
        return

    # Armed from the response of the last good writeback, because the next fetch of the series waits for it
    count = {"writes": 0}

    def arm(burst_address):
        if burst_address == address:
            count["writes"] += 1
            if count["writes"] == writebacks:
                memory.write_faults[address] = (RESP_SLVERR, landed)
    memory.after_write.append(arm)


def candidates_seen(bench):
    """(list index, candidate) for every candidate the ring gave."""
    found = []
    for records in bench.driver.lists:
        header = decode_header(records[0])
        found += [(header["index"], decode_candidate(record)) for record in records[1:1 + header["count"]]]
    return found


def assert_quiet(bench, counters):
    records = len(candidates_seen(bench))
    triggers = bench.env.trig_sink.triggers[bench.trigger_start:]
    assert records == 0 and not triggers, f"white noise gave {records} list records and {len(triggers)} triggers"
    assert counters["CNT_CAND"] == 0, f"white noise gave {counters['CNT_CAND']} candidates"


def short_block(block, beats, tlast, first=False):
    block.data_beats = beats
    block.tlast = tlast
    block.first = first
    return block


async def first_flag_on_short_block(dut, seed, beats, tlast):
    run = await series_run(dut, seed)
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
    run = await series_run(dut, seed)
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
    run = await series_run(dut, seed)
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
