"""Series runs with short blocks: the model's record after every block, and what the context memory kept."""

import copy

from mfb_bench import CTX_BASE, Bench
from mfb_ctx_mem import BEAT_BYTES, RESP_SLVERR
from mfb_ctx_record import RECORD_BYTES, model_beats, sequence
from mfb_model.records import decode_candidate, decode_context_time, decode_header
from mfb_stimulus import Traffic

SIGMA = 100.0

SEED_VERDICT = "seed"
GAP_VERDICT = "gap"
CONTINUOUS_VERDICT = "continuous"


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


class SeriesRun:
    def __init__(self, bench, traffic, written):
        self.bench = bench
        self.traffic = traffic
        self.written = written
        build = bench.build
        self.series = [beam * build.trials + trial for beam in range(bench.beams) for trial in range(bench.trials)]
        self.expected = {series: [] for series in self.series}
        self.verdicts = {series: [] for series in self.series}
        # What the memory keeps of each writeback: "new", "old" or "torn"
        self.kept = {series: [] for series in self.series}
        # Writebacks whose own fetch had a read error, so they follow an absent record
        self.unread = {series: set() for series in self.series}

    def number(self, beam, trial):
        return beam * self.bench.build.trials + trial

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
                    series = self.number(entry["beam"], entry["trial"])
                    context = copy.deepcopy(model.contexts[model._record_address(series)])
                    self.expected[series].append(model_beats(context, self.bench.build))
                    self.verdicts[series].append(entry["verdict"])
                    self.kept[series].append("new")
                group = []
        assert not group, "the last block is cut by a header that never comes"

    def periods(self, first, last, pulses=(), beams=None):
        blocks = []
        for period in range(first, last):
            index = self.traffic.period_index(period)
            for beam in range(self.bench.beams) if beams is None else beams:
                blocks += self.traffic.block_set(period, beam, [pulse for pulse in pulses if pulse.index == index])
        return blocks

    def write_error(self, series, kept):
        """The series' last writeback ends with an error, and the memory keeps the new, old or a torn record."""
        self.bench.model.context_write_error(series, kept)
        self.kept[series][-1] = kept

    def read_error(self, series):
        """The series' next fetch reads an error beat, so its record is absent for that block."""
        self.bench.model.invalidate_context(series, error=True)
        self.unread[series].add(len(self.kept[series]))

    def sequences(self, series):
        """Sequence numbers of the series' writebacks, each one more than the record read or 0 when absent."""
        numbers = []
        stored = None
        for number, kept in enumerate(self.kept[series]):
            value = 0 if stored is None or number in self.unread[series] else (stored + 1) & 0xFFFF
            numbers.append(value)
            if kept == "new":
                stored = value
            elif kept == "torn":
                stored = None
        return numbers

    def check_writebacks(self):
        for series in self.series:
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


async def series_run(dut, seed, trials, beams=1):
    bench = Bench(dut, seed=seed, trace=True)
    await bench.start(beams=beams, trials=trials)
    traffic = Traffic(bench.build, seed, beams=beams, trials=trials, noise_sigma=SIGMA)
    run = SeriesRun(bench, traffic, log_writebacks(bench))
    await bench.enable()
    return run


def after_writebacks(bench, series, writebacks, action):
    """Call action at the response of the series' given writeback, before its next fetch can start."""
    address = CTX_BASE + RECORD_BYTES * series
    count = {"writes": 0}

    def hook(burst_address):
        if burst_address == address:
            count["writes"] += 1
            if count["writes"] == writebacks:
                action()
    bench.env.ctx_mem.after_write.append(hook)
    return count


def arm_write_error(bench, series, writebacks, landed, response=RESP_SLVERR):
    """Answer the series' writeback after the given number of good ones with an error, landing the beats given."""
    memory = bench.env.ctx_mem
    address = CTX_BASE + RECORD_BYTES * series

    def arm():
        memory.write_faults[address] = (response, landed)
    if writebacks == 0:
        arm()
        return None
    return after_writebacks(bench, series, writebacks, arm)


def arm_read_error(bench, series, writebacks, response, beat=1):
    """Answer one beat of the series' fetch after the given number of writebacks with an error."""
    memory = bench.env.ctx_mem
    address = CTX_BASE + RECORD_BYTES * series + BEAT_BYTES * beat

    def arm():
        memory.read_faults[address] = response
    return after_writebacks(bench, series, writebacks, arm)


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


VERDICT_LETTERS = {"S": SEED_VERDICT, "G": GAP_VERDICT, "C": CONTINUOUS_VERDICT}


def check_series(run, blocks, verdicts, reseed_bits):
    """The model's verdicts and the block's reseed bits, by (beam, trial), one letter or digit a block.

    A series left out had a whole seed block followed by continuous ones, blocks in all.
    """
    for series in run.series:
        beam, trial = divmod(series, run.bench.build.trials)
        letters = verdicts.get((beam, trial), "S" + "C" * (blocks - 1))
        expected = [VERDICT_LETTERS[letter] for letter in letters]
        assert run.verdicts[series] == expected, \
            f"the model gives beam {beam} trial {trial} the verdicts {run.verdicts[series]}, expected {expected}"
        bits = [int(digit) for digit in reseed_bits.get((beam, trial), "0" * len(letters))]
        seen = run.reseed_bits(series)
        assert seen == bits, f"beam {beam} trial {trial} wrote the reseed bits {seen}, expected {bits}"


def check_counters(counters, **expected):
    for name, value in expected.items():
        assert counters[name] == value, f"{name} is {counters[name]}, expected {value}"
