"""Cross-beam coincidence at the top level on the small build, compared record for record with the model."""

import copy
from dataclasses import replace

import cocotb
import numpy as np
from mfb_model import decode_candidate, decode_header
from mfb_model.records import trigger_beats

from mfb_bench import Bench
from mfb_driver import (COIN_COUNTERS, COIN_DROP, COIN_FLAG, COIN_OFF, COIN_VETO, CTRL_ENABLE, REGISTERS,
                        RESP_OKAY, RESP_SLVERR, STATUS_IDLE, build_reset_values)
from mfb_stimulus import Pulse, Traffic, pulse_samples, quantize

COIN_TRIALS = 8
TRIGGER_LATENCY_LIMIT = 4096

# A block period is the block length in raw samples at 64 us, counted in clocks of 384 MHz
CLOCKS_PER_RAW_SAMPLE = 24576

CTRL_ADDRESS = 0x010
RING_STALL_CLOCKS = 5000

# Coincidence bits of the list header and the candidate record
PARTIAL_BIT = 132
FLAGGED_LSB = 136
REMOVED_LSB = 144
MASK_LSB = 224
INTERFERENCE_BIT = 232
HEADER_COIN_BITS = 1 << PARTIAL_BIT | 0xFF << FLAGGED_LSB | 0xFF << REMOVED_LSB
HEADER_COUNT_BITS = 0xFF << 64
RECORD_COIN_BITS = 0x1FF << MASK_LSB


def header_coin(record):
    return {"partial": record >> PARTIAL_BIT & 1, "flagged": record >> FLAGGED_LSB & 0xFF,
            "removed": record >> REMOVED_LSB & 0xFF}


def record_coin(record):
    return {"mask": record >> MASK_LSB & 0xFF, "interference": record >> INTERFERENCE_BIT & 1}


def without_coin(records):
    """A list with its coincidence fields cleared, as the bank without coincidence writes it."""
    return [records[0] & ~HEADER_COIN_BITS] + [record & ~RECORD_COIN_BITS for record in records[1:]]


class CoinBench(Bench):
    """The bench with an optional second model that sees the same beats with coincidence off."""

    shadow = None

    def keep_shadow(self):
        self.shadow = copy.deepcopy(self.model)

    def send_beats(self, beats):
        if self.shadow is not None:
            for tdata, tuser, tlast in beats:
                self.shadow.push_beat(tdata, tuser, bool(tlast))
        super().send_beats(beats)

    async def enable(self):
        if self.shadow is not None:
            self.shadow.write_reg(CTRL_ADDRESS, CTRL_ENABLE)
        await super().enable()


async def coin_bench(dut, seed, mode, veto=False, coin_time=None, coin_trial=None, trials=COIN_TRIALS,
                     shadow=False, ring_size=None, **options):
    """Small build, both beams active, coincidence set up while idle, and by default a trigger stream that never
    stalls."""
    options.setdefault("trigger_ready", 1.0)
    bench = CoinBench(dut, seed=seed, **options)
    await bench.start(trials=trials, **({} if ring_size is None else {"ring_size": ring_size}))
    if shadow:
        bench.keep_shadow()
    driver = bench.driver
    await driver.write("COIN_CTRL", mode | (COIN_VETO if veto else 0), expect=RESP_OKAY)
    if coin_time is not None:
        await driver.write("COIN_TIME", coin_time, expect=RESP_OKAY)
    if coin_trial is not None:
        await driver.write("COIN_TRIAL", coin_trial, expect=RESP_OKAY)
    bench.mode = mode
    bench.coin_beams = build_reset_values(bench.build)["COIN_BEAMS"]
    bench.list_start = len(bench.feed.list_cycles())
    bench.timed_trigger_start = len(bench.env.trig_sink.triggers)
    traffic = Traffic(bench.build, seed, trials=trials)
    return bench, traffic


def expect(bench, condition, message):
    if not condition:
        bench.env.error(message)
    return condition


# stimulus

def event(traffic, period, beam, trial, arrival, snr=30.0, level=0, trials=3):
    """A pulse over adjacent trials centred on one, brightest in the middle, so that it forms one cluster."""
    index = traffic.period_index(period)
    first = trial - (trials - 1) // 2
    shape = {1: (1.0,), 3: (0.5, 1.0, 0.55)}[trials]
    return [Pulse(beam, first + step, index, arrival, level, 0, 0, snr * scale) for step, scale in enumerate(shape)]


def copied_sets(traffic, period, pulses, trial_shift=0, time_shift=0, index=None):
    """Beam 0's set with the pulses, and beam 1's set made of the same samples.

    Beam 1's trial t carries beam 0's trial t - trial_shift (modulo the trials), rolled late by time_shift raw
    samples, at its own index. With one trial shift in every period, each beam-1 series holds exactly the statistics
    and history of its beam-0 series up to the rolled period, so the clusters of that period are beam 0's moved by
    exactly the shifts, as long as the roll is a multiple of 8 raw samples (whole samples at every level).
    """
    zero = traffic.block_set(period, 0, pulses)
    count = len(zero)
    one = []
    for trial in range(count):
        source = zero[(trial - trial_shift) % count]
        samples = np.roll(source.samples, time_shift) if time_shift else source.samples.copy()
        one.append(replace(source, beam=1, trial=trial, samples=samples, pulses=[],
                           index=source.index if index is None else index))
    return zero, one


def find_records(bench, beam, index, trial, arrival, reach=32):
    """Every (header, record) in the ring of the beam whose trials hold the trial and whose time is near."""
    found = []
    truth = index + arrival
    for records in bench.driver.lists:
        header = decode_header(records[0])
        if header["beam"] != beam:
            continue
        for record in records[1:]:
            fields = decode_candidate(record)
            if fields["trial_lo"] <= trial <= fields["trial_hi"] and abs(fields["toa_int"] - truth) < reach:
                found.append((records[0], record))
    return found


def one_record(bench, beam, index, trial, arrival, what):
    found = find_records(bench, beam, index, trial, arrival)
    if not expect(bench, len(found) == 1, f"{what}: {len(found)} records of beam {beam} near trial {trial}, "
                                          f"time {index + arrival:.1f} in the ring, one expected"):
        return None, None
    return found[0]


# measurement

def trigger_origins(bench):
    """List header of every trigger the model sends, by its two beats."""
    origins = {}
    model = bench.model
    for beats, number in zip(model.triggers, model.trigger_lists):
        origins.setdefault((int(beats[0]), int(beats[1])), model.lists[number][0])
    for records in bench.driver.lists:
        for record in records[1:]:
            origins.setdefault(trigger_beats(record), records[0])
    return origins


def set_closes(bench):
    closes = {}
    for beam, index in bench.set_last_beat:
        cycle = bench.set_close_cycle(beam, index)
        if cycle is not None:
            closes.setdefault(beam, []).append((index, cycle))
    return closes


def latencies(bench):
    """Trigger latency from the close of the trigger's own set, and list latency from the close of the set that
    completes the list's judgement (the last of its own and, for every other active beam, that beam's first set
    at or above the list's index) to the list's last ring write response. Flush lists are left out of both, and
    partial lists out of the second, because no set close completes them. Each is (clocks, beam, index)."""
    env = bench.env
    origins = trigger_origins(bench)
    trigger = []
    unplaced = 0
    for beat0, beat1, cycle in env.trig_sink.triggers[bench.timed_trigger_start:]:
        header = origins.get((beat0, beat1))
        if header is None:
            unplaced += 1
            continue
        fields = decode_header(header)
        closed = None if fields["flush"] else bench.set_close_cycle(fields["beam"], fields["index"])
        if closed is not None:
            trigger.append((cycle - closed, fields["beam"], fields["index"]))

    closes = set_closes(bench)
    listed = []
    partial = 0
    for cycle, header in bench.feed.list_cycles()[bench.list_start:]:
        fields = decode_header(header)
        if fields["flush"]:
            continue
        if header_coin(header)["partial"]:
            partial += 1
            continue
        completing = []
        for beam in range(bench.beams):
            if beam == fields["beam"]:
                reached = [closed for index, closed in closes.get(beam, []) if index == fields["index"]]
            else:
                reached = [closed for index, closed in closes.get(beam, []) if index >= fields["index"]]
            if not reached:
                break
            completing.append(min(reached))
        else:
            listed.append((cycle - max(completing), fields["beam"], fields["index"]))
    return trigger, listed, unplaced, partial


def report_latencies(bench, trigger_stall=False):
    """Print both latencies against their limits, with every miss, and fail the test on a miss.

    Where the test itself holds the trigger stream, the trigger latency is printed but cannot be held to its limit.
    """
    log = bench.env.log
    period = bench.build.block * CLOCKS_PER_RAW_SAMPLE
    trigger, listed, unplaced, partial = latencies(bench)
    limits = {"trigger": TRIGGER_LATENCY_LIMIT, "list": period}
    timed = (("list", listed),) if trigger_stall else (("trigger", trigger), ("list", listed))
    misses = [f"{kind} of beam {beam} set {index:#x} after {clocks} clocks"
              for kind, measured in timed for clocks, beam, index in measured if clocks > limits[kind]]
    worst_trigger = max((clocks for clocks, _, _ in trigger), default=None)
    worst_list = max((clocks for clocks, _, _ in listed), default=None)
    trigger_met = worst_trigger is None or worst_trigger <= TRIGGER_LATENCY_LIMIT
    list_met = worst_list is None or worst_list <= period
    log.info("MEASURE %-58s %-26s %s", "target", "measured", "result")
    log.info("MEASURE %-58s %-26s %s", "trigger within 4,096 clocks of its set's close",
             f"worst {worst_trigger} of {len(trigger)}",
             "stream held by the test" if trigger_stall else "met" if trigger_met else "MISSED")
    log.info("MEASURE %-58s %-26s %s", f"list within a block period ({period:,} clocks)",
             f"worst {worst_list} of {len(listed)}", "met" if list_met else "MISSED")
    log.info("MEASURE %-58s %-26s %s", "lists judged partial, not timed", f"{partial}", "-")
    if unplaced:
        log.info("MEASURE %d triggers match no model or ring record, so they are not timed", unplaced)
    for line in misses:
        log.info("MEASURE miss: %s", line)
    if not trigger_stall:
        expect(bench, trigger_met, f"a trigger left {worst_trigger} clocks after its set's close, over "
                                   f"{TRIGGER_LATENCY_LIMIT}")
    if bench.mode != COIN_OFF:
        expect(bench, list_met, f"a list reached the ring {worst_list} clocks after its judgement's set close, "
                                f"over the block period of {period}")


def check_counts(bench, counters):
    """Header counts against the records that follow, and the counters against the headers."""
    flagged = removed = partial = 0
    for records in bench.driver.lists:
        coin = header_coin(records[0])
        marked = sum(record_coin(record)["interference"] for record in records[1:])
        if bench.mode == COIN_DROP:
            expect(bench, marked == 0, f"a list in the drop mode still holds {marked} interference records")
            expect(bench, coin["removed"] == coin["flagged"],
                   f"header counts {coin['flagged']} flagged and {coin['removed']} removed in the drop mode")
        elif bench.mode == COIN_FLAG:
            expect(bench, coin["flagged"] == marked and coin["removed"] == 0,
                   f"header counts {coin['flagged']} flagged and {coin['removed']} removed, "
                   f"{marked} records are marked")
        for record in records[1:]:
            coin_fields = record_coin(record)
            beam = decode_candidate(record)["beam"]
            expect(bench, not coin_fields["mask"] >> beam & 1, f"a record of beam {beam} has its own beam in its "
                                                                f"mask {coin_fields['mask']:#x}")
            expect(bench, coin_fields["mask"] >> bench.beams == 0,
                   f"mask {coin_fields['mask']:#x} names a beam that is not active")
            if bench.mode != COIN_OFF:
                expect(bench, coin_fields["interference"] == int(bin(coin_fields["mask"]).count("1") >=
                                                                 bench.coin_beams),
                       f"interference bit {coin_fields['interference']} with mask {coin_fields['mask']:#x}")
        flagged += coin["flagged"]
        removed += coin["removed"]
        partial += coin["partial"]
    # Lists dropped for a full ring were judged too, so their counts are in the counters but not in the ring
    dropped = counters["CNT_LIST_DROP"] > 0
    for name, seen in (("CNT_COIN_FLAG", flagged), ("CNT_COIN_DROP", removed), ("CNT_COIN_PARTIAL", partial)):
        agrees = counters[name] >= seen if dropped else counters[name] == seen
        expect(bench, agrees, f"{name} is {counters[name]}, the ring's headers count {seen}")
    return flagged, removed, partial


async def finish(bench, trigger_stall=False):
    """Disable, drain and compare: the case's own checks first, then the model, and fail on any error."""
    counters = await bench.finish(compare=False)
    report_latencies(bench, trigger_stall)
    check_counts(bench, counters)
    return counters


def compare(bench, counters):
    bench.check(counters)


# cases

async def run_interference(dut, mode):
    """Two block periods with interference in both beams at one time over overlapping trials, beam 0 first in one
    period and beam 1 first in the other, and a pulse in beam 0 alone, 40 raw samples later, in both."""
    bench, traffic = await coin_bench(dut, 801, mode)
    await bench.enable()
    events = {1: 44.0, 2: 60.0}
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    for period, arrival in events.items():
        interference = [event(traffic, period, beam, 3, arrival) for beam in (0, 1)]
        alone = event(traffic, period, 0, 5, arrival + 40.0, snr=25.0)
        order = (0, 1) if period == 1 else (1, 0)
        for beam in order:
            blocks += traffic.block_set(period, beam, interference[beam] + (alone if beam == 0 else []))
    blocks += traffic.block_set(3, 0) + traffic.block_set(3, 1)
    await bench.run(blocks)
    counters = await finish(bench)

    for period, arrival in events.items():
        index = traffic.period_index(period)
        for beam in (0, 1):
            found = find_records(bench, beam, index, 3, arrival)
            if mode == COIN_FLAG:
                expect(bench, len(found) == 1, f"period {period}: {len(found)} interference records of beam {beam}")
                for _, record in found:
                    coin = record_coin(record)
                    expect(bench, coin == {"mask": 1 << (1 - beam), "interference": 1},
                           f"period {period}: beam {beam}'s interference record has {coin}")
            else:
                expect(bench, not found, f"period {period}: beam {beam}'s interference record is still in the ring")
        if mode == COIN_DROP:
            # Beam 1 had the interference alone, so its list is written empty
            for records in bench.driver.lists:
                header = decode_header(records[0])
                if (header["beam"], header["index"]) == (1, index):
                    expect(bench, header["count"] == 0 and header_coin(records[0])["removed"] == 1,
                           f"period {period}: beam 1's list holds {header['count']} records and "
                           f"{header_coin(records[0])['removed']} removed, an empty list with one removed expected")
        header, record = one_record(bench, 0, index, 5, arrival + 40.0, f"period {period} lone pulse")
        if record is not None:
            expect(bench, record_coin(record) == {"mask": 0, "interference": 0},
                   f"period {period}: the lone pulse 40 samples off the interference is {record_coin(record)}")
    expect(bench, counters["CNT_COIN_FLAG"] == 4, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 4 expected")
    expected_drops = 4 if mode == COIN_DROP else 0
    expect(bench, counters["CNT_COIN_DROP"] == expected_drops,
           f"CNT_COIN_DROP is {counters['CNT_COIN_DROP']}, {expected_drops} expected")
    expect(bench, counters["CNT_COIN_PARTIAL"] == 0, f"CNT_COIN_PARTIAL is {counters['CNT_COIN_PARTIAL']}")
    compare(bench, counters)


@cocotb.test()
async def test_interference_flagged(dut):
    """Interference in both beams at one time over overlapping trials is flagged in both, and nothing else is."""
    await run_interference(dut, COIN_FLAG)


@cocotb.test()
async def test_interference_dropped(dut):
    """The same traffic in the drop mode: the interference records leave the lists and are counted."""
    await run_interference(dut, COIN_DROP)


@cocotb.test()
async def test_single_beam_pulse_not_flagged(dut):
    """A pulse in one beam only is never flagged, nor are pulses of the other beam just off in time or trial."""
    bench, traffic = await coin_bench(dut, 811, COIN_FLAG)
    await bench.enable()
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    # beam 0 alone in period 1, beam 1 alone in period 2, and near misses in period 3
    blocks += traffic.block_set(1, 0, event(traffic, 1, 0, 3, 60.0)) + traffic.block_set(1, 1)
    blocks += traffic.block_set(2, 1, event(traffic, 2, 1, 4, 80.0)) + traffic.block_set(2, 0)
    later = event(traffic, 3, 0, 1, 40.0, trials=1) + event(traffic, 3, 0, 5, 70.0)
    misses = event(traffic, 3, 1, 6, 40.0, trials=1) + event(traffic, 3, 1, 5, 70.0 + 24.0)
    blocks += traffic.block_set(3, 0, later) + traffic.block_set(3, 1, misses)
    blocks += traffic.block_set(4, 0) + traffic.block_set(4, 1)
    await bench.run(blocks)
    counters = await finish(bench)

    places = [(0, 1, 3, 60.0), (1, 2, 4, 80.0), (0, 3, 1, 40.0), (0, 3, 5, 70.0), (1, 3, 6, 40.0),
              (1, 3, 5, 94.0)]
    for beam, period, trial, arrival in places:
        _, record = one_record(bench, beam, traffic.period_index(period), trial, arrival,
                               f"beam {beam} period {period} trial {trial}")
        if record is not None:
            expect(bench, record_coin(record) == {"mask": 0, "interference": 0},
                   f"beam {beam} period {period} trial {trial}: {record_coin(record)} with no partner")
    expect(bench, counters["CNT_COIN_FLAG"] == 0, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 0 expected")
    compare(bench, counters)


@cocotb.test()
async def test_rule_edges(dut):
    """Beam 1 is beam 0's data moved 16 raw samples late and 4 trials up (modulo 9 trials), which puts one pulse
    pair exactly on the time and trial limits (flagged) and the other one trial beyond (not flagged)."""
    trials = 9
    bench, traffic = await coin_bench(dut, 821, COIN_FLAG, coin_time=16, coin_trial=2, trials=trials)
    await bench.enable()
    blocks = []
    for period in range(3):
        pulses = event(traffic, 1, 0, 0, 40.0, trials=1) + event(traffic, 1, 0, 6, 90.0, trials=1) \
            if period == 1 else []
        zero, one = copied_sets(traffic, period, pulses, trial_shift=4, time_shift=16 if period == 1 else 0)
        blocks += zero + one
    await bench.run(blocks)
    counters = await finish(bench)

    index = traffic.period_index(1)
    # trial 0 against trial 4 is exactly 2 * COIN_TRIAL apart, trial 6 against trial 1 one more
    for beam, trial, arrival, flagged in ((0, 0, 40.0, True), (1, 4, 56.0, True), (0, 6, 90.0, False),
                                          (1, 1, 106.0, False)):
        _, record = one_record(bench, beam, index, trial, arrival, f"beam {beam} trial {trial}")
        if record is None:
            continue
        expected = {"mask": 1 << (1 - beam), "interference": 1} if flagged else {"mask": 0, "interference": 0}
        expect(bench, record_coin(record) == expected,
               f"beam {beam} trial {trial}: {record_coin(record)}, {expected} expected at the rule's edge")
    pairs = [(find_records(bench, 0, index, 0, 40.0), find_records(bench, 1, index, 4, 56.0))]
    for zero, one in pairs:
        if zero and one:
            difference = decode_candidate(one[0][1])["toa_int"] - decode_candidate(zero[0][1])["toa_int"]
            expect(bench, difference == 16, f"the copied pulse is {difference} raw samples late, 16 intended")
    compare(bench, counters)


@cocotb.test()
async def test_carried_partner(dut):
    """A cluster of beam 0 carried into its next list, whose partner in beam 1 is not: the later record is flagged
    and the partner, judged before the carried one arrived, is not."""
    bench, traffic = await coin_bench(dut, 831, COIN_FLAG, coin_time=255)
    await bench.enable()
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    end = bench.build.block - 20.0
    blocks += traffic.block_set(1, 0, event(traffic, 1, 0, 4, end))
    blocks += traffic.block_set(1, 1, event(traffic, 1, 1, 4, 80.0))
    for period in (2, 3):
        blocks += traffic.block_set(period, 0) + traffic.block_set(period, 1)
    await bench.run(blocks)
    counters = await finish(bench)

    index = traffic.period_index(1)
    header, record = one_record(bench, 0, index, 4, end, "carried cluster")
    if record is not None:
        fields = decode_header(header)
        expect(bench, decode_candidate(record)["carried"] == 1 and fields["index"] == traffic.period_index(2),
               f"the cluster near the block end went into the list of {fields['index']:#x}, carried "
               f"{decode_candidate(record)['carried']}, so the case was not reached")
        expect(bench, record_coin(record) == {"mask": 0b10, "interference": 1},
               f"the carried record is {record_coin(record)}, flagged by beam 1 expected")
    header, record = one_record(bench, 1, index, 4, 80.0, "partner")
    if record is not None:
        expect(bench, decode_header(header)["index"] == index and not decode_candidate(record)["carried"],
               "the partner was carried as well, so the case was not reached")
        expect(bench, record_coin(record) == {"mask": 0, "interference": 0},
               f"the partner, judged before the carried record arrived, is {record_coin(record)}")
    expect(bench, counters["CNT_COIN_FLAG"] == 1, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 1 expected")
    compare(bench, counters)


class RingStall:
    """Holds the ring's write address channel for a number of clocks and checks it at the port."""

    def __init__(self, bench, clocks):
        self.env = bench.env
        self.clocks = clocks
        self.low = 0
        self.longest = 0
        self.offered = 0
        self.env.ticker.add(self.step)

    def step(self, cycle, in_reset):
        dut = self.env.dut
        if int(dut.m_axi_ring_awready.value):
            self.low = 0
            return
        self.low += 1
        self.longest = max(self.longest, self.low)
        if int(dut.m_axi_ring_awvalid.value):
            self.offered += 1

    async def run(self):
        env = self.env
        env.pauses.set_probability(env.ring_mem.aw_channel, 1.0)
        await env.wait_cycles(self.clocks)
        env.pauses.set_probability(env.ring_mem.aw_channel, 1.0 - env.memory_ready)


@cocotb.test()
async def test_stopped_beam(dut):
    """Beam 1's data stop after its first set while it stays active, so beam 0's full lists fill the record store
    and the oldest are judged partial, with the ring's write channel held for 5,000 clocks; then beam 1 returns.

    Every trial is active, so that beam 0's sets close further apart than the stall lasts, which is the condition
    under which the trigger latency holds with the ring stalled.
    """
    bench, traffic = await coin_bench(dut, 841, COIN_FLAG, trials=None)
    await bench.enable()
    build = bench.build

    # One more cluster than a list keeps, on trials apart or far apart in time, and none near the block end
    places = ((0, 40.0), (2, 50.0), (4, 60.0), (6, 70.0), (0, 95.0))

    def pulses(period):
        return [pulse for number, (trial, arrival) in enumerate(places)
                for pulse in event(traffic, period, 0, trial, arrival - 2.0 * period, snr=24.0 + number, trials=1)]

    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    for period in range(1, 7):
        blocks += traffic.block_set(period, 0, pulses(period))
    bench.send(blocks)

    # The fifth full list finds no room, and its forced judgement meets the stalled ring
    stall = RingStall(bench, RING_STALL_CLOCKS)
    await bench.env.wait_until(lambda: bench.set_close_cycle(0, traffic.period_index(5)) is not None, 400000,
                               "the close of beam 0's fifth full set")
    await stall.run()
    await bench.drain_while_streaming(drain_every=256)
    bench.send(traffic.block_set(6, 1) + traffic.block_set(7, 1) + traffic.block_set(7, 0))
    await bench.drain_while_streaming(drain_every=256)
    counters = await finish(bench)

    expect(bench, stall.longest >= RING_STALL_CLOCKS and stall.offered > 0,
           f"AWREADY was low for at most {stall.longest} clocks with {stall.offered} offers during it")
    closes = [bench.set_close_cycle(0, traffic.period_index(period)) for period in range(1, 7)]
    spacing = min(later - earlier for earlier, later in zip(closes, closes[1:]))
    bench.env.log.info("MEASURE beam 0's sets closed at least %d clocks apart, the ring stalled for %d", spacing,
                       RING_STALL_CLOCKS)
    expect(bench, spacing > RING_STALL_CLOCKS, f"beam 0's sets closed only {spacing} clocks apart, within the "
                                               f"stall of {RING_STALL_CLOCKS}")

    # From beam 1's first list to its return only the record store's room decides
    order = [(decode_header(records[0])["beam"], decode_header(records[0])["index"]) for records in bench.driver.lists]
    wanted = [(0, traffic.period_index(0)), (1, traffic.period_index(0))]
    wanted += [(0, traffic.period_index(period)) for period in range(1, 7)]
    expect(bench, order[:len(wanted)] == wanted, f"the ring's first lists are {order[:len(wanted)]}, {wanted} "
                                                 f"expected")
    stopped = bench.driver.lists[2:len(wanted)]
    waiting = []
    expected = []
    for records in stopped:
        size = len(records)
        while waiting and (sum(waiting) + size > 2 * build.beams * (build.K + 1) or
                           len(waiting) + 1 > 4 * build.beams):
            waiting.pop(0)
            expected.append(True)
        waiting.append(size)
    expected += [False] * len(waiting)
    seen = [bool(header_coin(records[0])["partial"]) for records in stopped]
    expect(bench, seen == expected, f"partial marks {seen}, the record store's room gives {expected}")
    expect(bench, any(expected), "no list was judged partial, so the store never filled")
    expect(bench, counters["CNT_COIN_PARTIAL"] == sum(expected),
           f"CNT_COIN_PARTIAL is {counters['CNT_COIN_PARTIAL']}, {sum(expected)} expected")
    compare(bench, counters)


@cocotb.test()
async def test_disable_with_waiting_lists(dut):
    """Beam 0 runs two sets ahead of beam 1 and is then disabled: every waiting list leaves, partial only where its
    rule does not hold, and the flush list of a carried cluster follows it."""
    bench, traffic = await coin_bench(dut, 851, COIN_FLAG)
    await bench.enable()
    end = bench.build.block - 20.0
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    pair = [event(traffic, 1, beam, 3, 64.0) for beam in (0, 1)]
    blocks += traffic.block_set(1, 0, pair[0])
    blocks += traffic.block_set(2, 0, event(traffic, 2, 0, 5, 90.0) + event(traffic, 2, 0, 2, end))
    blocks += traffic.block_set(1, 1, pair[1])
    await bench.run(blocks)
    await bench.env.wait_stream_drained()
    await bench.env.wait_cycles(4000)
    await bench.driver.drain_ring()
    before = [(decode_header(records[0])["beam"], decode_header(records[0])["index"])
              for records in bench.driver.lists]
    counters = await finish(bench)

    first, second, third = (traffic.period_index(period) for period in range(3))
    # Beam 0's second list is judged at once when beam 1's arrives, but waits behind the third, which waits on beam 1
    expect(bench, before == [(0, first), (1, first), (0, second)],
           f"lists in the ring before the disable: {before}, beam 0's third and beam 1's second must wait")
    order = [(decode_header(records[0])["beam"], decode_header(records[0])["index"], decode_header(records[0])["flush"],
              header_coin(records[0])["partial"]) for records in bench.driver.lists]
    wanted = [(0, first, 0, 0), (1, first, 0, 0), (0, second, 0, 0), (0, third, 0, 1), (1, second, 0, 0),
              (0, third, 1, 1)]
    expect(bench, order == wanted, f"lists (beam, index, flush, partial) {order}, expected {wanted}")
    for beam in (0, 1):
        _, record = one_record(bench, beam, second, 3, 64.0, f"pair in beam {beam}")
        if record is not None:
            expect(bench, record_coin(record)["interference"] == 1, f"beam {beam}'s pair record is not flagged")
    expect(bench, counters["CNT_COIN_PARTIAL"] == 2, f"CNT_COIN_PARTIAL is {counters['CNT_COIN_PARTIAL']}, "
                                                    f"2 expected")
    compare(bench, counters)


def mixed_traffic(traffic, periods=4):
    """Interference in both beams and single-beam pulses at random places, some of them near a block end."""
    rng = np.random.default_rng(traffic.rng.integers(1 << 30))
    blocks = []
    for period in range(periods):
        sets = {0: [], 1: []}
        if period:
            arrival = float(rng.uniform(24.0, 90.0))
            trial = int(rng.integers(1, COIN_TRIALS - 1))
            for beam in (0, 1):
                sets[beam] += event(traffic, period, beam, trial, arrival + float(rng.uniform(-4.0, 4.0)))
            for beam in (0, 1):
                sets[beam] += traffic.random_pulses(period, beam, 2, snr_range=(15.0, 40.0), levels=[0, 1])
        order = (0, 1) if period % 2 else (1, 0)
        for beam in order:
            blocks += traffic.block_set(period, beam, sets[beam])
    return blocks


async def run_mode(dut, mode):
    bench, traffic = await coin_bench(dut, 861, mode, shadow=True)
    await bench.enable()
    await bench.run(mixed_traffic(traffic))
    counters = await finish(bench)

    # The bank without coincidence, fed the same beats, gives the same lists but for the coincidence fields
    bench.shadow.flush()
    plain = bench.shadow.lists
    seen = bench.driver.lists
    if mode == COIN_OFF:
        for records in seen:
            expect(bench, without_coin(records) == records, "a list in the off mode has a coincidence field set")
        for name in COIN_COUNTERS:
            expect(bench, counters[name] == 0, f"{name} is {counters[name]} in the off mode")
        expect(bench, seen == plain, "the off mode's lists differ from the bank's without coincidence")
    elif mode == COIN_FLAG:
        expect(bench, [without_coin(records) for records in seen] == plain,
               "the flag mode's lists, less their coincidence fields, differ from the bank's without coincidence")
        expect(bench, counters["CNT_COIN_FLAG"] > 0, "no record was flagged, so the traffic held no interference")
    else:
        expect(bench, len(seen) == len(plain), f"{len(seen)} lists in the drop mode, {len(plain)} without "
                                               f"coincidence")
        for records, reference in zip(seen, plain):
            kept = without_coin(records)
            removed = header_coin(records[0])["removed"]
            expect(bench, kept[0] & ~HEADER_COUNT_BITS == reference[0] & ~HEADER_COUNT_BITS
                   and len(kept) + removed == len(reference) and all(record in reference for record in kept[1:]),
                   f"a drop-mode list of {len(kept) - 1} records and {removed} removed is not a cut of the bank's "
                   f"list of {len(reference) - 1}")
        expect(bench, counters["CNT_COIN_DROP"] > 0, "no record was removed, so the traffic held no interference")
    compare(bench, counters)


@cocotb.test()
async def test_mode_off(dut):
    """Mode off on mixed traffic: every list and trigger exactly as in the bank without coincidence."""
    await run_mode(dut, COIN_OFF)


@cocotb.test()
async def test_mode_flag(dut):
    """The same traffic in the flag mode: the bank's lists whole, with masks, flags and header counts."""
    await run_mode(dut, COIN_FLAG)


@cocotb.test()
async def test_mode_drop(dut):
    """The same traffic in the drop mode: the bank's lists less their interference records."""
    await run_mode(dut, COIN_DROP)


async def run_veto(dut, mode):
    """The beam whose list arrives first triggers on the interference and the later one is vetoed, in both beam
    orders, beside a bright pulse in the later beam alone."""
    bench, traffic = await coin_bench(dut, 871, mode, veto=True)
    await bench.enable()
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    events = {1: (0, 40.0), 2: (1, 50.0)}
    for period, (leader, arrival) in events.items():
        sets = {beam: event(traffic, period, beam, 4, arrival, snr=32.0) for beam in (0, 1)}
        sets[1 - leader] += event(traffic, period, 1 - leader, 2, arrival + 60.0, snr=28.0)
        for beam in (leader, 1 - leader):
            blocks += traffic.block_set(period, beam, sets[beam])
    blocks += traffic.block_set(3, 0) + traffic.block_set(3, 1)
    await bench.run(blocks)
    counters = await finish(bench)

    sent = [decode_candidate(beat0 | beat1 << 64) for beat0, beat1, _ in bench.env.trig_sink.triggers]

    def triggered(beam, index, trial, arrival):
        return [fields for fields in sent if fields["beam"] == beam and fields["trial"] == trial
                and abs(fields["toa_int"] - index - arrival) < 32]

    for period, (leader, arrival) in events.items():
        index = traffic.period_index(period)
        expect(bench, len(triggered(leader, index, 4, arrival)) == 1,
               f"period {period}: beam {leader}, whose list came first, did not trigger once on the interference")
        expect(bench, not triggered(1 - leader, index, 4, arrival),
               f"period {period}: beam {1 - leader}, whose list came second, triggered on the interference")
        expect(bench, len(triggered(1 - leader, index, 2, arrival + 60.0)) == 1,
               f"period {period}: beam {1 - leader}'s lone pulse did not trigger once")
        for beam in (0, 1):
            if mode == COIN_DROP:
                expect(bench, not find_records(bench, beam, index, 4, arrival),
                       f"period {period}: beam {beam}'s interference record is in the ring in the drop mode")
                continue
            _, record = one_record(bench, beam, index, 4, arrival, f"period {period} beam {beam} interference")
            if record is not None:
                expect(bench, record_coin(record) == {"mask": 1 << (1 - beam), "interference": 1},
                       f"period {period}: beam {beam}'s ring record is {record_coin(record)}, the final mask "
                       f"holds the other beam")
    expect(bench, counters["CNT_COIN_VETO"] == 2, f"CNT_COIN_VETO is {counters['CNT_COIN_VETO']}, 2 expected")
    expect(bench, counters["CNT_TRIG"] == len(bench.env.trig_sink.triggers),
           f"CNT_TRIG is {counters['CNT_TRIG']} for {len(bench.env.trig_sink.triggers)} triggers sent")
    compare(bench, counters)


@cocotb.test()
async def test_trigger_veto(dut):
    """With the veto on, the earlier beam still triggers on interference and the later one is vetoed and counted."""
    await run_veto(dut, COIN_FLAG)


@cocotb.test()
async def test_trigger_veto_dropped(dut):
    """The veto in the drop mode: the earlier beam's trigger is sent although its record later leaves the list."""
    await run_veto(dut, COIN_DROP)


@cocotb.test()
async def test_key_older_than_window(dut):
    """Beam 1 jumps 2^32 raw samples ahead with a copy of beam 0's pulse, so its integer time equals that of beam 0's
    key modulo 2^32, which has not expired but lies far outside the set-index window: no match. A pair in the
    jumped period is flagged."""
    bench, traffic = await coin_bench(dut, 881, COIN_FLAG)
    build = bench.build
    await bench.enable()
    jump = 1 << 32
    old = traffic.period_index(1)
    new = old + jump

    zero, one = copied_sets(traffic, 0, [])
    blocks = zero + one
    zero, one = copied_sets(traffic, 1, event(traffic, 1, 0, 3, 60.0), index=new)
    control = event(traffic, 1, 1, 6, 100.0, trials=1)[0]
    one[6] = replace(one[6], samples=quantize(one[6].samples + pulse_samples(build.block, control, build.taus,
                                                                               traffic.noise_sigma)))
    blocks += zero + one
    partner = traffic.block_set(2, 0, event(traffic, 2, 0, 6, 100.0, trials=1))
    blocks += [replace(block, index=new) for block in partner]
    for beam in (0, 1):
        blocks += [replace(block, index=new + build.block) for block in traffic.block_set(3, beam)]
    await bench.run(blocks)
    counters = await finish(bench)

    _, record = one_record(bench, 0, old, 3, 60.0, "beam 0's pulse under the old key")
    _, copied = one_record(bench, 1, new, 3, 60.0, "beam 1's copy 2^32 samples later")
    if record is not None and copied is not None:
        old_time = decode_candidate(record)["toa_int"]
        new_time = decode_candidate(copied)["toa_int"]
        expect(bench, new_time - old_time == jump,
               f"the copy's time {new_time:#x} is not {old_time:#x} plus 2^32, so the case was not reached")
        for what, found in (("beam 0's old record", record), ("beam 1's copy", copied)):
            expect(bench, record_coin(found) == {"mask": 0, "interference": 0},
                   f"{what} is {record_coin(found)}, matched across the set-index window")
    for beam in (0, 1):
        _, found = one_record(bench, beam, new, 6, 100.0, f"control pulse of beam {beam}")
        if found is not None:
            expect(bench, record_coin(found) == {"mask": 1 << (1 - beam), "interference": 1},
                   f"beam {beam}'s control pulse is {record_coin(found)}")
    expect(bench, counters["CNT_COIN_FLAG"] == 2, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 2 expected")
    compare(bench, counters)


@cocotb.test()
async def test_new_run_after_idle(dut):
    """A second run over the same set indices after idle: the first run's keys and latest set indices are gone, so a
    pulse where the first run left a live key is not flagged, and a pair whose beam 1 list comes first is."""
    bench, traffic = await coin_bench(dut, 891, COIN_FLAG)
    await bench.enable()
    index = traffic.period_index(1)
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    blocks += traffic.block_set(1, 0, event(traffic, 1, 0, 3, 60.0)) + traffic.block_set(1, 1)
    await bench.run(blocks)
    counters = await finish(bench)
    expect(bench, counters["CNT_COIN_FLAG"] == 0, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']} after the first run")

    # Idle, so the coincidence registers take writes again
    await bench.driver.write("COIN_TIME", 24, expect=RESP_OKAY)
    bench.timed_trigger_start = len(bench.env.trig_sink.triggers)
    bench.list_start = len(bench.feed.list_cycles())
    first_lists = len(bench.driver.lists)
    second = Traffic(bench.build, 892, trials=COIN_TRIALS)
    await bench.enable()
    blocks = second.block_set(0, 1) + second.block_set(0, 0)
    blocks += second.block_set(1, 1, event(second, 1, 1, 3, 60.0) + event(second, 1, 1, 6, 100.0, trials=1))
    blocks += second.block_set(1, 0, event(second, 1, 0, 6, 100.0, trials=1))
    await bench.run(blocks)
    counters = await finish(bench)

    later = bench.driver.lists[first_lists:]
    found = [(decode_header(records[0])["beam"], record) for records in later for record in records[1:]
             if decode_header(records[0])["index"] == index]
    lone = [record for beam, record in found if beam == 1 and decode_candidate(record)["trial_lo"] <= 3
            <= decode_candidate(record)["trial_hi"]]
    pair = [(beam, record) for beam, record in found if decode_candidate(record)["trial_lo"] == 6]
    expect(bench, len(lone) == 1 and record_coin(lone[0]) == {"mask": 0, "interference": 0},
           f"beam 1's pulse on the first run's key: {[record_coin(record) for record in lone]}, one record with no "
           f"mask expected")
    expect(bench, sorted(beam for beam, _ in pair) == [0, 1] and all(
        record_coin(record) == {"mask": 1 << (1 - beam), "interference": 1} for beam, record in pair),
        f"the second run's pair: {[(beam, record_coin(record)) for beam, record in pair]}, both flagged expected")
    expect(bench, counters["CNT_COIN_FLAG"] == 2, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 2 expected")
    compare(bench, counters)


async def expect_refused(bench, register, value, why):
    driver = bench.driver
    before = await driver.read_value(register)
    await driver.write(register, value, expect=RESP_SLVERR)
    after = await driver.read_value(register)
    expect(bench, after == before, f"{register} changed from {before:#x} to {after:#x} on a write of {value:#x} "
                                   f"refused {why}")


@cocotb.test()
async def test_coincidence_registers(dut):
    """Reset values, writes accepted while idle, out-of-range values refused, and every coincidence register
    refused while enabled, under traffic and while draining, then accepted again at idle."""
    bench, traffic = await coin_bench(dut, 901, COIN_OFF)
    driver = bench.driver
    build = bench.build
    resets = {"COIN_CTRL": 0, "COIN_TIME": 16, "COIN_TRIAL": 2,
              "COIN_BEAMS": build_reset_values(build)["COIN_BEAMS"]}
    for register, value in resets.items():
        seen = await driver.read_value(register)
        expect(bench, seen == value, f"{register} reads {seen:#x} after reset, {value:#x} expected")
    for name in COIN_COUNTERS:
        seen = await driver.read_value(name)
        expect(bench, seen == 0, f"{name} reads {seen} after reset")

    # out of range while idle
    for value in (3, 3 | COIN_VETO):
        await expect_refused(bench, "COIN_CTRL", value, "for mode 3")
    for value in (0, build.beams, 15):
        await expect_refused(bench, "COIN_BEAMS", value, "outside 1 to beams - 1")

    # accepted while idle, with a byte strobe
    for register, value in (("COIN_CTRL", COIN_DROP | COIN_VETO), ("COIN_TIME", 0xFFFF), ("COIN_TRIAL", 0x3FF),
                            ("COIN_BEAMS", build.beams - 1)):
        await driver.write(register, value, expect=RESP_OKAY)
        seen = await driver.read_value(register)
        expect(bench, seen == value, f"{register} reads {seen:#x} after a write of {value:#x} while idle")
    await driver.write("COIN_TIME", 0x0500, strb=0x2, expect=RESP_OKAY)
    seen = await driver.read_value("COIN_TIME")
    expect(bench, seen == 0x05FF, f"COIN_TIME reads {seen:#x} after a write of its upper byte, 0x5ff expected")
    for register, value in (("COIN_CTRL", COIN_FLAG), ("COIN_TIME", 16), ("COIN_TRIAL", 2)):
        await driver.write(register, value, expect=RESP_OKAY)
    bench.mode = COIN_FLAG

    # enabled, before and under traffic
    await bench.enable()
    for register, value in (("COIN_CTRL", COIN_DROP), ("COIN_TIME", 40), ("COIN_TRIAL", 5), ("COIN_BEAMS", 1)):
        await expect_refused(bench, register, value, "while enabled")
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    pair = [event(traffic, 1, beam, 3, 64.0) for beam in (0, 1)]
    blocks += traffic.block_set(1, 0, pair[0]) + traffic.block_set(1, 1, pair[1])
    blocks += traffic.block_set(2, 0, event(traffic, 2, 0, 4, bench.build.block - 20.0))
    bench.send(blocks)
    await bench.env.wait_cycles(2000)
    await expect_refused(bench, "COIN_CTRL", COIN_DROP, "under traffic")
    await bench.drain_while_streaming()
    await bench.env.wait_stream_drained()

    # draining: the last block is still in the pipeline and beam 0's last list waits on beam 1
    await driver.write("CTRL", 0, expect=RESP_OKAY)
    await expect_refused(bench, "COIN_CTRL", COIN_DROP, "while draining")
    await expect_refused(bench, "COIN_BEAMS", 0, "while draining")
    status = await driver.read_value("STATUS")
    expect(bench, not status & STATUS_IDLE, f"STATUS {status:#x} is idle right after the disable, so the writes "
                                            f"did not meet the drain")
    counters = await finish(bench)

    await driver.write("COIN_CTRL", COIN_DROP, expect=RESP_OKAY)
    seen = await driver.read_value("COIN_CTRL")
    expect(bench, seen == COIN_DROP, f"COIN_CTRL reads {seen:#x} after a write at idle")
    expect(bench, counters["CNT_COIN_FLAG"] == 2, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 2 expected")
    compare(bench, counters)


@cocotb.test()
async def test_reset_with_waiting_lists(dut):
    """A reset while beam 0's list waits on beam 1: the list never reaches the ring, and a run after the reset over
    the same set indices finds neither the old key nor the old latest set index."""
    bench, traffic = await coin_bench(dut, 911, COIN_FLAG)
    env = bench.env
    await bench.enable()
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    blocks += traffic.block_set(1, 0, event(traffic, 1, 0, 3, 60.0))
    await bench.run(blocks)
    await env.wait_stream_drained()
    await env.wait_cycles(3000)
    await bench.driver.drain_ring()
    before = [(decode_header(records[0])["beam"], decode_header(records[0])["index"])
              for records in bench.driver.lists]
    wanted = [(0, traffic.period_index(0)), (1, traffic.period_index(0))]
    expect(bench, before == wanted, f"lists in the ring before the reset: {before}, {wanted} expected, with beam 0's "
                                    f"second waiting")
    bench.assert_clean()

    # Records written before the reset carry the old epoch, so a fresh model sees them as absent like the block
    await env.reset(cycles=4)
    await bench.program(epoch=1, trials=COIN_TRIALS)
    seen = await bench.driver.read_value("COIN_CTRL")
    expect(bench, seen == COIN_OFF, f"COIN_CTRL reads {seen:#x} after reset")
    await bench.driver.write("COIN_CTRL", COIN_FLAG, expect=RESP_OKAY)
    bench.list_start = len(bench.feed.list_cycles())
    bench.timed_trigger_start = len(env.trig_sink.triggers)
    second = Traffic(bench.build, 912, trials=COIN_TRIALS)
    await bench.enable()
    blocks = second.block_set(0, 1) + second.block_set(0, 0)
    blocks += second.block_set(1, 1, event(second, 1, 1, 3, 60.0) + event(second, 1, 1, 6, 100.0, trials=1))
    blocks += second.block_set(1, 0, event(second, 1, 0, 6, 100.0, trials=1))
    await bench.run(blocks)
    counters = await finish(bench)

    index = second.period_index(1)
    _, record = one_record(bench, 1, index, 3, 60.0, "beam 1's pulse on the key left before the reset")
    if record is not None:
        expect(bench, record_coin(record) == {"mask": 0, "interference": 0},
               f"beam 1's pulse on the key left before the reset is {record_coin(record)}")
    for beam in (0, 1):
        _, record = one_record(bench, beam, index, 6, 100.0, f"pair in beam {beam}")
        if record is not None:
            expect(bench, record_coin(record) == {"mask": 1 << (1 - beam), "interference": 1},
                   f"beam {beam}'s pair record is {record_coin(record)}, flagged expected")
    expect(bench, counters["CNT_COIN_FLAG"] == 2, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 2 expected")
    compare(bench, counters)


@cocotb.test()
async def test_key_store_room(dut):
    """Beam 1 falls silent while beam 0 fills the key store, so the oldest key, of an early list already judged
    partial, is freed for room. Beam 1's late list then meets only the keys still stored: its pulse on the freed key
    is not flagged and its pulse on the next key of the same list is."""
    bench, traffic = await coin_bench(dut, 921, COIN_FLAG)
    build = bench.build
    await bench.enable()
    places = ((0, 40.0), (2, 50.0), (4, 60.0), (6, 70.0))
    early = ((3, 44.0, 40.0), (6, 84.0, 32.0))

    def pulses(period, count):
        return [pulse for number, (trial, arrival) in enumerate(places[:count])
                for pulse in event(traffic, period, 0, trial, arrival + 2.0 * period, snr=24.0 + number, trials=1)]

    # Beam 0's keys: 2 in its first full list, K in each of the next seven, 3 in the last, one more than the store
    keys = 4 * build.beams * build.K
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    blocks += traffic.block_set(1, 0, [pulse for trial, arrival, snr in early
                                       for pulse in event(traffic, 1, 0, trial, arrival, snr=snr, trials=1)])
    full = (keys - 2 - 3 + 1) // build.K
    for period in range(2, 2 + full):
        blocks += traffic.block_set(period, 0, pulses(period, build.K))
    last = 2 + full
    blocks += traffic.block_set(last, 0, pulses(last, 3))
    late = [pulse for trial, arrival, _ in early for pulse in event(traffic, 1, 1, trial, arrival, snr=40.0, trials=1)]
    blocks += traffic.block_set(1, 1, late)
    await bench.run(blocks)
    counters = await finish(bench)

    stored = [len(records) - 1 for records in bench.driver.lists if decode_header(records[0])["beam"] == 0]
    expect(bench, sum(stored) == keys + 1, f"beam 0's lists hold {stored} records, {keys + 1} keys in all intended")
    index = traffic.period_index(1)
    for trial, arrival, flagged in ((3, 44.0, False), (6, 84.0, True)):
        _, record = one_record(bench, 1, index, trial, arrival, f"beam 1's late pulse at trial {trial}")
        if record is not None:
            expected = {"mask": 1, "interference": 1} if flagged else {"mask": 0, "interference": 0}
            expect(bench, record_coin(record) == expected,
                   f"beam 1's late pulse at trial {trial} is {record_coin(record)}, {expected} expected with the "
                   f"{'stored' if flagged else 'freed'} key")
        _, record = one_record(bench, 0, index, trial, arrival, f"beam 0's early pulse at trial {trial}")
        if record is not None:
            expect(bench, record_coin(record) == {"mask": 0, "interference": 0},
                   f"beam 0's early pulse at trial {trial}, judged long before, is {record_coin(record)}")
    compare(bench, counters)


@cocotb.test()
async def test_veto_with_stalled_triggers(dut):
    """The veto while the trigger stream is held and the trigger FIFO overflows: every bright record is sent,
    dropped or vetoed, and a vetoed one is counted in neither of the trigger counters."""
    bench, traffic = await coin_bench(dut, 931, COIN_FLAG, veto=True, coin_time=8, trigger_ready=0.0)
    bench.trigger_drops_allowed = True
    await bench.enable()

    # The interference and three lone pulses in each beam, at least 20 raw samples from any pulse of the other beam
    lone = {0: ((0, 60.0), (7, 60.0), (0, 100.0)), 1: ((0, 80.0), (7, 80.0), (6, 110.0))}
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    for period in (1, 2, 3):
        order = (1, 0) if period == 2 else (0, 1)
        for beam in order:
            pulses = event(traffic, period, beam, 4, 30.0)
            for trial, arrival in lone[beam]:
                pulses += event(traffic, period, beam, trial, arrival, trials=1)
            blocks += traffic.block_set(period, beam, pulses)
    blocks += traffic.block_set(4, 0) + traffic.block_set(4, 1)
    await bench.run(blocks)
    await bench.env.wait_cycles(2000)
    bench.env.trig_sink.ready_probability = 1.0
    counters = await finish(bench, trigger_stall=True)

    threshold = REGISTERS["TRIG0"][2]
    bright = sum(1 for records in bench.driver.lists for record in records[1:]
                 if decode_candidate(record)["snr"] >= threshold)
    handled = counters["CNT_TRIG"] + counters["CNT_TRIG_DROP"] + counters["CNT_COIN_VETO"]
    expect(bench, handled == bright, f"{counters['CNT_TRIG']} sent, {counters['CNT_TRIG_DROP']} dropped and "
                                     f"{counters['CNT_COIN_VETO']} vetoed for {bright} records at or above TRIG")
    expect(bench, counters["CNT_COIN_VETO"] == 3, f"CNT_COIN_VETO is {counters['CNT_COIN_VETO']}, 3 expected")
    expect(bench, counters["CNT_TRIG_DROP"] > 0, "no trigger was dropped, so the FIFO never overflowed")
    compare(bench, counters)


@cocotb.test()
async def test_full_ring(dut):
    """Flag mode with a ring of eight records that software leaves full for a while: lists are dropped after their
    judgement, their triggers still leave, and the lists that fit are flagged as the model flags them."""
    bench, traffic = await coin_bench(dut, 941, COIN_FLAG, ring_size=8)
    bench.drops_allowed = True
    await bench.enable()
    blocks = traffic.block_set(0, 0) + traffic.block_set(0, 1)
    for period in (1, 2, 3):
        order = (1, 0) if period == 2 else (0, 1)
        for beam in order:
            pulses = event(traffic, period, beam, 4, 30.0 + 10.0 * period)
            pulses += event(traffic, period, beam, 1 + 5 * beam, 100.0, trials=1)
            blocks += traffic.block_set(period, beam, pulses)
    blocks += traffic.block_set(4, 0) + traffic.block_set(4, 1)
    bench.send(blocks)
    await bench.drain_while_streaming(drain=False)
    await bench.env.wait_cycles(3000)
    counters = await finish(bench)

    expect(bench, counters["CNT_LIST_DROP"] > 0, "no list was dropped, so the ring never filled")
    expect(bench, counters["CNT_COIN_FLAG"] == 6, f"CNT_COIN_FLAG is {counters['CNT_COIN_FLAG']}, 6 judged "
                                                  f"interference records expected, dropped lists included")
    expect(bench, counters["CNT_TRIG"] + counters["CNT_TRIG_DROP"] == 12,
           f"{counters['CNT_TRIG']} triggers sent and {counters['CNT_TRIG_DROP']} dropped, 12 bright records")
    compare(bench, counters)
