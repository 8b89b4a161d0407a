"""Clustering unit tests: event bundles in, candidate records and list headers out."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

import clus_reference
from mfb_model import records as layout
from clus_reference import MASK32, P, Candidate, ClusterModel

LINKS = (16, 24)
BLOCK = P["MFB_BLOCK"]
VERDICT_GAP = P["MFB_VERDICT_GAP"]

# Random cases keep to 16 trials a set, so the large build runs as short as the small one
TRIAL_CAP = 16


def select_build(dut):
    """Takes the build's sizes from the carry store's address width (beam bits and six slot bits)."""
    global BLOCK
    build = "large" if len(dut.u_carry.ram_addr) == 6 + 3 else "small"
    clus_reference.use_build(build)
    BLOCK = P["MFB_BLOCK"]
    return build


def threshold_bank(link):
    return link << P["MFB_THR_LINK_LSB"]


def stamp_range():
    """Integer times that the time unit can stamp, relative to the set's index (interface specification,
    Time of arrival): offset -1, fraction -8 and the largest group delay at the deepest level, up to
    the block's last raw sample."""
    earliest = (((16 + (1 << P["MFB_GD_W"]) - 1) << (P["MFB_LEVELS"] - 1)) + 8 + 15) // 16
    return -earliest, P["MFB_BLOCK"] - 1


def pack_desc(beam, trial, index, verdict=0, bank=0, set_start=0, set_end=0, broken=0):
    desc = beam << P["MFB_DESC_BEAM_LSB"]
    desc |= trial << P["MFB_DESC_TRIAL_LSB"]
    desc |= index << P["MFB_DESC_INDEX_LSB"]
    desc |= verdict << P["MFB_DESC_VERDICT_LSB"]
    desc |= bank << P["MFB_DESC_CBANK_BIT"]
    desc |= set_start << P["MFB_DESC_BSET_START_BIT"]
    desc |= set_end << P["MFB_DESC_BSET_END_BIT"]
    desc |= broken << P["MFB_DESC_BREAK_BIT"]
    return desc


def pack_bundle(start=None, candidate=None, end=False):
    bundle = 0
    if start is not None:
        bundle |= 1 << P["MFB_EV_START_BIT"]
        bundle |= pack_desc(**start) << P["MFB_EV_DESC_LSB"]
    if candidate is not None:
        bundle |= 1 << P["MFB_EV_CAND_BIT"]
        bundle |= candidate.level << P["MFB_EV_LEVEL_LSB"]
        bundle |= candidate.tmpl << P["MFB_EV_TMPL_LSB"]
        bundle |= (candidate.snr & ((1 << P["MFB_SNR_W"]) - 1)) << P["MFB_EV_SNR_LSB"]
        bundle |= candidate.toa << P["MFB_EV_TOA_LSB"]
        bundle |= candidate.taus << P["MFB_EV_TAUS_LSB"]
        bundle |= candidate.tau8 << P["MFB_EV_TAU8_LSB"]
        bundle |= candidate.gap << P["MFB_EV_GAP_BIT"]
        bundle |= candidate.sat << P["MFB_EV_SAT_BIT"]
    if end:
        bundle |= 1 << P["MFB_EV_END_BIT"]
    return bundle


class Stream:
    """Builds the bundles of a test and feeds the reference model the same events."""

    def __init__(self, rng=None, links=LINKS):
        self.rng = rng or random.Random(1)
        self.model = ClusterModel(links)
        self.bundles = []

    def block(self, beam, trial, index, candidates, bank=0, set_start=False, set_end=False, gap=False, broken=False):
        start = dict(
            beam=beam,
            trial=trial,
            index=index,
            verdict=VERDICT_GAP if gap else 0,
            bank=bank,
            set_start=int(set_start),
            set_end=int(set_end),
            broken=int(broken),
        )
        self.model.start(beam, trial, index, bank, gap, set_start, set_end, broken)
        candidates = [Candidate(trial, *fields) for fields in candidates]
        earliest, latest = stamp_range()
        for candidate in candidates:
            offset = clus_reference.s32(candidate.time - index)
            assert earliest <= offset <= latest, f"a candidate at {offset} raw samples from its set's index"
        for candidate in candidates:
            self.model.candidate(candidate)
        self.model.end()

        # pack the start with the first candidate and the end with the last one at random
        steps = list(candidates)
        first = steps.pop(0) if steps and self.rng.random() < 0.5 else None
        last = steps.pop() if steps and self.rng.random() < 0.5 else None
        if first is not None and not steps and last is None and self.rng.random() < 0.5:
            self.bundles.append(pack_bundle(start=start, candidate=first, end=True))
            return
        self.bundles.append(pack_bundle(start=start, candidate=first))
        for candidate in steps:
            self.bundles.append(pack_bundle(candidate=candidate))
        if last is not None:
            self.bundles.append(pack_bundle(candidate=last, end=True))
        else:
            self.bundles.append(pack_bundle(end=True))

    def block_set(self, beam, index, trials, bank=0, gap_trials=(), broken=False, closed=True):
        """trials: one candidate list per trial, trial 0 upwards."""
        for trial, candidates in enumerate(trials):
            self.block(
                beam,
                trial,
                index,
                candidates,
                bank=bank,
                set_start=trial == 0,
                set_end=closed and trial == len(trials) - 1,
                gap=trial in gap_trials,
                broken=broken and trial == 0,
            )


def describe(record):
    words = layout.record_words(record)
    return f"type {layout.record_type(record):#x} words " + " ".join(f"{word:016x}" for word in words)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.records = []
        self.counts = {"early": 0, "carry_full": 0, "forced": 0, "flush_done": 0}
        self.min_free = 64

    async def reset(self, start_clock=True, links=LINKS):
        dut = self.dut
        select_build(dut)
        if start_clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.time_ev_valid.value = 0
        dut.time_ev_data.value = 0
        dut.clus_out_ready.value = 0
        dut.regs_flush.value = 0
        dut.regs_thr_bank0.value = threshold_bank(links[0])
        dut.regs_thr_bank1.value = threshold_bank(links[1])
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def run(self, bundles, ready_chance=1.0, send_chance=1.0, flush=False, stall=0, rng=None, limit=200000):
        """Sends the bundles within the FIFO credit and collects the output until the block is idle."""
        dut = self.dut
        rng = rng or random.Random(2)
        pending = list(bundles)
        cycle = 0
        idle_run = 0
        flush_sent = False
        last_activity = 0

        # every bundle closes at most one cluster and opens at most one list, so more records than this is a runaway
        record_cap = len(self.records) + 2 * len(pending) + 2 * P["MFB_BEAMS"] * 64 + 16
        while cycle < limit:
            await RisingEdge(dut.clk)
            await ReadOnly()
            flush_done_before = self.counts["flush_done"]
            out_valid = int(dut.clus_out_valid.value)
            out_rec = int(dut.clus_out_rec.value) if out_valid else 0
            out_end = int(dut.clus_out_end.value) if out_valid else 0
            free = int(dut.clus_fifo_free.value)
            idle = int(dut.clus_idle.value)
            self.min_free = min(self.min_free, free)
            self.counts["early"] += int(dut.clus_cnt_early.value)
            self.counts["carry_full"] += int(dut.clus_cnt_carry_full.value)
            self.counts["forced"] += int(dut.clus_cnt_forced.value)
            self.counts["flush_done"] += int(dut.clus_flush_done.value)
            await Timer(1, unit="ps")

            ready = int(cycle >= stall and rng.random() < ready_chance)
            dut.clus_out_ready.value = ready
            if out_valid and ready:
                self.records.append((bool(out_end), out_rec))
                last_activity = cycle
                assert len(self.records) <= record_cap, "the clustering keeps sending records that no bundle explains"

            # cycle watchdog: a hang shows as nothing sent and nothing taken for a long time
            assert cycle - last_activity <= stall + STALL_LIMIT, (
                f"the clustering made no progress for {STALL_LIMIT} clocks"
            )

            send = pending and free > 0 and rng.random() < send_chance
            if send:
                last_activity = cycle
            dut.time_ev_valid.value = int(bool(send))
            dut.time_ev_data.value = pending.pop(0) if send else 0

            # Like the registers, hold the flush request until the clock after the done pulse
            if flush and not pending and not flush_sent and idle:
                flush_sent = True
            dut.regs_flush.value = int(flush_sent and flush_done_before == 0)

            done = not pending and idle and not out_valid and (flush_sent or not flush)
            idle_run = idle_run + 1 if done else 0
            if idle_run > 8:
                break
            cycle += 1
        assert cycle < limit, f"the clustering did not finish within {limit} clocks"
        dut.time_ev_valid.value = 0
        return cycle


def check(bench, model):
    expected = model.out
    got = bench.records
    for position, (want, have) in enumerate(zip(expected, got)):
        assert want == have, (
            f"output {position} differs:\n expected {'header' if want[0] else 'record'} {describe(want[1])}"
            f"\n got      {'header' if have[0] else 'record'} {describe(have[1])}"
        )
    assert len(got) == len(expected), f"{len(got)} outputs, expected {len(expected)}"
    assert bench.counts["early"] == model.early, f"early closes {bench.counts['early']}, expected {model.early}"
    assert bench.counts["carry_full"] == model.carry_full, (
        f"carry-full closes {bench.counts['carry_full']}, expected {model.carry_full}"
    )
    assert bench.counts["forced"] == model.forced, f"forced closes {bench.counts['forced']}, expected {model.forced}"


def headers(records):
    return [record for is_header, record in records if is_header]


INDEX = 0x0000_1234_5678_9A00
STALL_LIMIT = 5000

# Short link lengths, so that many unlinked entries fit in the times of one set
SHORT_LINKS = (2, 6)


@cocotb.test()
async def test_link(dut):
    """Members within a trial, a level and the link length join one cluster."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream()
    base = INDEX & MASK32
    stream.block_set(
        0,
        INDEX,
        [
            [(0, (base + 10) << 4, 3000), (1, (base + 100) << 4 | 5, 2500)],
            [(1, (base + 20) << 4 | 3, 3500), (0, (base + 100) << 4, 2600)],
            [(2, (base + 36) << 4, 2000)],
            [],
        ],
    )
    await bench.run(stream.bundles)
    check(bench, stream.model)
    records = [record for is_header, record in bench.records if not is_header]
    assert len(records) == 2
    members = sorted(layout.decode_candidate(record)["members"] for record in records)
    assert members == [2, 3], f"member counts {members}"


@cocotb.test()
async def test_merge(dut):
    """A candidate between two clusters merges them, also back to back with the forwarding path."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(3))
    base = INDEX & MASK32
    trials = [
        [(0, (base + 10) << 4, 1000), (0, (base + 40) << 4, 1100), (1, (base + 70) << 4, 1200), (0, (base + 200) << 4, 900)],
        [(1, (base + 26) << 4, 1500), (1, (base + 55) << 4, 1300), (2, (base + 86) << 4, 1250)],
        [(2, (base + 150) << 4, 700), (2, (base + 166) << 4, 800), (2, (base + 182) << 4, 750), (1, (base + 198) << 4, 600)],
        [(1, (base + 40) << 4, 400)],
    ]
    stream.block_set(0, INDEX, trials)
    await bench.run(stream.bundles)
    check(bench, stream.model)


@cocotb.test()
async def test_full_table(dut):
    """A new cluster in a full table first closes the entry with the lowest last trial."""
    bench = Bench(dut)
    await bench.reset(links=SHORT_LINKS)
    stream = Stream(random.Random(4), links=SHORT_LINKS)
    base = (INDEX & MASK32) - 200
    trials = [
        [(0, (base + 8 * slot) << 4, 500 + slot) for slot in range(40)],
        [(1, (base + 8 * slot + 4) << 4, 600 + slot) for slot in range(35)],
        [(2, (base + 8 * slot) << 4, 700 + slot) for slot in range(10)],
    ]
    stream.block_set(1, INDEX, trials)
    await bench.run(stream.bundles)
    check(bench, stream.model)
    assert stream.model.early > 0, "the case did not fill the table"


@cocotb.test()
async def test_sweep(dut):
    """End-of-trial sweeps close clusters that can no longer grow, in index order."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(5))
    base = INDEX & MASK32
    trials = [
        [(0, (base + 5) << 4, 800), (0, (base + 60) << 4, 810)],
        [(0, (base + 60) << 4, 820)],
        [(1, (base + 30) << 4, 830)],
        [(1, (base + 30) << 4, 840), (3, (base + 90) << 4, 850)],
        [],
        [(0, (base + 10) << 4, 860)],
    ]
    stream.block_set(0, INDEX, trials)
    await bench.run(stream.bundles, ready_chance=0.5)
    check(bench, stream.model)
    assert headers(bench.records), "no list header"


@cocotb.test()
async def test_carry_reload(dut):
    """Clusters near the block end are carried, reloaded at the beam's next set and extended through their box."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(6))
    first = INDEX
    second = INDEX + BLOCK
    end = (first + BLOCK) & MASK32
    stream.block_set(
        0,
        first,
        [
            [(3, (end - 20) << 4, 900), (0, (end - 150) << 4, 700)],
            [(3, (end - 10) << 4, 950)],
            [(2, (end - 60) << 4, 600)],
        ],
    )
    stream.block_set(1, first, [[(3, (end - 5) << 4, 500)], []], bank=1)
    stream.block_set(
        0,
        second,
        [
            [(3, (end + 2) << 4, 1000), (0, (end + 100) << 4, 300)],
            [],
            [(3, (end - 40) << 4, 650)],
            [],
        ],
    )
    await bench.run(stream.bundles)
    check(bench, stream.model)
    carried = [record for is_header, record in bench.records if not is_header and layout.decode_candidate(record)["carried"]]
    assert carried, "no carried cluster was reported"


@cocotb.test()
async def test_carry_once(dut):
    """A carried cluster still near the block end closes forced instead of being carried again."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(7))
    end = (INDEX + BLOCK) & MASK32
    stream.block_set(0, INDEX, [[(3, (end - 10) << 4, 900)], [(3, (end - 8) << 4, 910)]])

    # with the link of bank 1 a chain of trials walks into the next block's horizon
    horizon = LINKS[1] + ((P["MFB_TAPS"] - 1) << min(4, P["MFB_LEVELS"] - 1))
    steps = (BLOCK - horizon - 10) // LINKS[1] + 2
    chain = [[(3, (end + 10 + LINKS[1] * step) << 4, 920 + step)] for step in range(steps)]
    stream.block_set(0, INDEX + BLOCK, chain + [[]], bank=1)
    await bench.run(stream.bundles)
    check(bench, stream.model)
    assert stream.model.forced > 0, "no carried cluster was forced closed"


@cocotb.test()
async def test_carry_full(dut):
    """Carries beyond the beam's 64 entries close forced and are counted."""
    bench = Bench(dut)
    await bench.reset(links=SHORT_LINKS)
    stream = Stream(random.Random(8), links=SHORT_LINKS)
    end = (INDEX + BLOCK) & MASK32
    trials = []
    for trial in range(6):
        if trial % 2 == 0:
            trials.append([(3, (end - 100 + trial // 2 + 3 * slot) << 4, 400 + slot) for slot in range(30)])
        else:
            trials.append([])
    stream.block_set(0, INDEX, trials)
    stream.block_set(0, INDEX + BLOCK, [[], []])
    await bench.run(stream.bundles)
    check(bench, stream.model)
    assert stream.model.carry_full > 0, "the carry store did not fill"


@cocotb.test()
async def test_flush(dut):
    """A flush closes the open set without carrying, then lists every beam's carried clusters."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(9))
    end = (INDEX + BLOCK) & MASK32
    stream.block_set(1, INDEX, [[(3, (end - 5) << 4, 900)], [(2, (end - 9) << 4, 950)]])
    stream.block_set(0, INDEX, [[(3, (end - 5) << 4, 800)], [(0, (end - 200) << 4, 700)], []], closed=False)
    stream.model.flush()
    await bench.run(stream.bundles, flush=True)
    check(bench, stream.model)
    assert bench.counts["flush_done"] == 1, f"flush done pulsed {bench.counts['flush_done']} times"
    flush_lists = [record for record in headers(bench.records) if layout.decode_header(record)["flush"]]
    assert len(flush_lists) == 2, f"{len(flush_lists)} flush lists, expected one for each beam"


def random_stream(rng, sets, sat_chance=0.0):
    stream = Stream(rng)
    index = {beam: INDEX + rng.randrange(1 << 20) * BLOCK for beam in range(P["MFB_BEAMS"])}
    for _ in range(sets):
        beam = rng.randrange(P["MFB_BEAMS"])
        bank = rng.randrange(2)
        end = (index[beam] + BLOCK) & MASK32
        trial_count = rng.randrange(1, min(P["MFB_TRIALS"], TRIAL_CAP) + 1)
        pulses = [(rng.randrange(-60, BLOCK - 20), rng.randrange(P["MFB_LEVELS"])) for _ in range(rng.randrange(1, 12))]
        trials = []
        for trial in range(trial_count):
            candidates = []
            for time, level in pulses:
                if rng.random() < 0.6:
                    toa = ((end - BLOCK + time + rng.randrange(-20, 21)) << 4) | rng.randrange(16)
                    candidates.append(
                        (
                            min(P["MFB_LEVELS"] - 1, max(0, level + rng.randrange(-1, 2))),
                            toa,
                            rng.choice((700, 900)) if rng.random() < 0.2 else rng.randrange(-2000, 60000),
                            rng.randrange(4),
                            rng.randrange(P["MFB_TAU_STATES"]),
                            rng.randrange(256),
                            int(rng.random() < 0.1),
                        )
                    )
                    if sat_chance:
                        candidates[-1] += (int(rng.random() < sat_chance),)
            trials.append(candidates)
        gaps = {trial for trial in range(trial_count) if rng.random() < 0.1}
        stream.block_set(beam, index[beam], trials, bank=bank, gap_trials=gaps, broken=rng.random() < 0.1)
        index[beam] += BLOCK
    return stream


@cocotb.test()
async def test_random(dut):
    """Random block sets on both beams with backpressure, checked against the reference, then a flush."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(10)
    stream = random_stream(rng, 24)
    stream.model.flush()
    await bench.run(stream.bundles, ready_chance=0.7, send_chance=0.8, flush=True, rng=rng)
    check(bench, stream.model)
    assert bench.counts["flush_done"] == 1
    assert stream.model.tau_moved > 20, f"only {stream.model.tau_moved} records take their tau from another member"


@cocotb.test()
async def test_saturation_flag(dut):
    """A few saturated members: each record flags a cluster with any, carried or merged, and no other."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(12)
    stream = random_stream(rng, 24, sat_chance=0.05)
    stream.model.flush()
    await bench.run(stream.bundles, ready_chance=0.8, rng=rng, flush=True)
    check(bench, stream.model)
    flags = [layout.decode_candidate(record)["saturated"] for record in cluster_records(bench.records)]
    carried = [layout.decode_candidate(record)["carried"] for record in cluster_records(bench.records)]
    assert 0 < sum(flags) < len(flags), f"{sum(flags)} of {len(flags)} records saturated"
    assert any(flag and hold for flag, hold in zip(flags, carried)), "no carried cluster kept its flag"
    assert stream.model.sat_joined > 0, "no cluster took its flag from a member other than its best"


@cocotb.test()
async def test_fifo_full(dut):
    """With the output stalled the FIFO fills to its 64 bundles, drops nothing, and drains in order."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(11)
    stream = random_stream(rng, 6)
    await bench.run(stream.bundles, stall=3000, rng=rng)
    check(bench, stream.model)
    assert bench.min_free == 0, f"the FIFO never filled (lowest free count {bench.min_free})"


@cocotb.test()
async def test_best_member(dut):
    """The best member follows the sort key down to the template on ties."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(12))
    base = INDEX & MASK32
    stream.block_set(
        0,
        INDEX,
        [
            [(1, (base + 10) << 4 | 2, 900, 3), (1, (base + 10) << 4 | 2, 900, 1), (1, (base + 12) << 4, 900, 0)],
            [(1, (base + 10) << 4 | 2, 900, 0), (2, (base + 10) << 4 | 2, 900, 0)],
            [(0, (base + 10) << 4 | 1, 900, 2), (0, (base + 80) << 4, -50, 0), (0, (base + 80) << 4, -40, 3)],
        ],
    )
    await bench.run(stream.bundles, ready_chance=0.3)
    check(bench, stream.model)


def dense_stream(rng, sets, link_bank, ordered):
    """Many candidates a trial, close in time, so most of them merge or extend the entry just written."""
    stream = Stream(rng)
    index = INDEX
    for _ in range(sets):
        base = index & MASK32
        trials = []
        for trial in range(rng.randrange(2, min(P["MFB_TRIALS"], TRIAL_CAP) + 1)):
            count = rng.randrange(0, 14)
            times = [rng.randrange(0, 350) for _ in range(count)]
            if ordered:
                times.sort()
            trials.append(
                [(rng.randrange(P["MFB_LEVELS"]), (base - 100 + time) << 4 | rng.randrange(16), rng.randrange(100, 5000)) for time in times]
            )
        stream.block_set(rng.randrange(P["MFB_BEAMS"]), index, trials, bank=link_bank)
        index += BLOCK
    return stream


async def count_high(dut, signal, tally):
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        tally[0] += int(signal.value)


@cocotb.test()
async def test_dense(dut):
    """Back-to-back candidates that keep hitting the entry of the update in flight, on both link lengths."""
    for seed, bank, ordered in ((20, 0, True), (21, 1, True), (22, 0, False), (23, 1, False)):
        bench = Bench(dut)
        await bench.reset(start_clock=seed == 20)
        rng = random.Random(seed)
        stream = dense_stream(rng, 8, bank, ordered)
        stream.model.flush()
        folds = [0]
        watcher = cocotb.start_soon(count_high(dut, dut.u_table.fold_step, folds))
        clocks = await bench.run(stream.bundles, ready_chance=0.9, flush=True, rng=rng)
        watcher.cancel()
        check(bench, stream.model)
        assert stream.model.merges > 0 and stream.model.chained > 0, "the case made no merge or no back-to-back link"
        candidates = stream.model.candidates
        dut._log.info(
            "seed %d: %d candidates, %d merges, %d links to the previous entry, %d fold clocks, %.2f clocks a candidate",
            seed, candidates, stream.model.merges, stream.model.chained, folds[0], clocks / candidates,
        )

        # each merge of n entries holds the table n - 1 clocks, and that is never more than one a candidate
        assert folds[0] == stream.model.folds, f"{folds[0]} fold clocks, expected {stream.model.folds}"
        assert folds[0] <= candidates, f"{folds[0]} fold clocks for {candidates} candidates"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic empties the FIFO, the table and the carry store, and a bundle in the first clock after it is taken."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(30)
    busy = random_stream(rng, 6)
    sent = 0
    for _ in range(400):
        await RisingEdge(dut.clk)
        await ReadOnly()
        free = int(dut.clus_fifo_free.value)
        await Timer(1, unit="ps")
        dut.clus_out_ready.value = int(rng.random() < 0.5)
        send = sent < len(busy.bundles) and free > 0
        dut.time_ev_valid.value = int(send)
        dut.time_ev_data.value = busy.bundles[sent] if send else 0
        sent += int(send)
    assert sent > 0
    await Timer(1, unit="ps")
    dut.rst_n.value = 0
    dut.time_ev_valid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.clus_out_valid.value) == 0, "clus_out_valid is asserted in reset"
    assert int(dut.clus_fifo_free.value) == 64, "the FIFO is not empty in reset"
    await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    dut.rst_n.value = 1

    # the first bundle goes in on the clock right after reset
    fresh = Stream(random.Random(31))
    end = (INDEX + BLOCK) & MASK32
    fresh.block_set(0, INDEX, [[(3, (end - 5) << 4, 900)], []])
    fresh.block_set(0, INDEX + BLOCK, [[(3, (end + 3) << 4, 950)], []])
    dut.time_ev_valid.value = 1
    dut.time_ev_data.value = fresh.bundles[0]
    bench.records = []
    await bench.run(fresh.bundles[1:], rng=rng)
    check(bench, fresh.model)


@cocotb.test()
async def test_time_wrap(dut):
    """Times wrap at 2^32 inside a set, and carried members meet sets whose index lies near 2^31 or 2^32 away."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(13))
    half = 1 << 31
    index = (INDEX & ~MASK32) | 0xFFFF_FF80

    # each set carries a pulse near its block end into the next one, whose index jumps as listed
    jumps = (BLOCK, half - BLOCK, half + 2 * BLOCK, half, 1 << 32, (1 << 32) + BLOCK, -BLOCK, BLOCK)
    for number, jump in enumerate(jumps + (None,)):
        base = index & MASK32
        end = (index + BLOCK) & MASK32
        rows = [
            [(1, (base + 120) << 4, 500 + number), (3, (end - 8) << 4, 900 + number)],
            [(1, (base + 136) << 4, 530 + number), (3, (end - 3) << 4, 910 + number), (2, (base - 12) << 4, 700)],
            [(1, (base + 150) << 4, 560 + number), (0, (base + 2) << 4, 720)],
        ]
        stream.block_set(0, index, rows)
        if jump is not None:
            index = (index + jump) % (1 << 64)
    await bench.run(stream.bundles)
    check(bench, stream.model)
    carried = [record for record in cluster_records(bench.records) if layout.decode_candidate(record)["carried"]]
    assert carried, "no carried cluster was reported"


@cocotb.test()
async def test_throughput(dut):
    """Queued candidates that each extend the entry written just before them leave the FIFO at one a clock."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(14))
    base = INDEX & MASK32
    count = 56
    stream.block_set(1, INDEX, [[(0, (base + 5) << 4, 100)]])
    stream.block_set(0, INDEX, [[(1, (base + 10 + step) << 4, 200 + step) for step in range(count)]])

    # the first set's header waits on the stalled output, so the second set queues up behind it
    for bundle in stream.bundles:
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        dut.time_ev_valid.value = 1
        dut.time_ev_data.value = bundle
    await RisingEdge(dut.clk)
    await Timer(1, unit="ps")
    dut.time_ev_valid.value = 0
    await RisingEdge(dut.clk)
    await ReadOnly()
    queued = 64 - int(dut.clus_fifo_free.value)
    assert queued >= count, f"only {queued} bundles queued"

    await Timer(1, unit="ps")
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        out_valid = int(dut.clus_out_valid.value)
        if out_valid:
            bench.records.append((bool(int(dut.clus_out_end.value)), int(dut.clus_out_rec.value)))
        free = int(dut.clus_fifo_free.value)
        await Timer(1, unit="ps")
        dut.clus_out_ready.value = 1
        cycles += 1
        if free == 64 or cycles > 10 * count:
            break
    dut._log.info("%d queued bundles with %d candidates drained in %d clocks", queued, count, cycles)
    assert cycles <= count + 16, f"{count} candidates took {cycles} clocks to leave the FIFO"
    await bench.run([])
    check(bench, stream.model)


def crowded_stream(rng, sets):
    """Many unrelated candidates a trial, so the table keeps filling while merges and carries go on."""
    stream = Stream(rng, links=SHORT_LINKS)
    earliest, _ = stamp_range()
    index = {beam: INDEX + rng.randrange(1 << 16) * BLOCK for beam in range(P["MFB_BEAMS"])}
    for _ in range(sets):
        beam = rng.randrange(P["MFB_BEAMS"])
        end = (index[beam] + BLOCK) & MASK32
        trials = []
        for _ in range(rng.randrange(2, TRIAL_CAP + 1)):
            candidates = []
            for _ in range(rng.randrange(30, 90)):
                if rng.random() < 0.3:
                    time = end - rng.randrange(1, 200)
                else:
                    time = end - rng.randrange(1, BLOCK - earliest + 1)
                candidates.append(
                    (rng.randrange(P["MFB_LEVELS"]), (time << 4) | rng.randrange(16), rng.randrange(3000), rng.randrange(4))
                )
            trials.append(candidates)
        stream.block_set(beam, index[beam], trials, bank=rng.randrange(2))
        index[beam] += BLOCK
    return stream


@cocotb.test()
async def test_crowded(dut):
    """Early closes of a full table mixed with merges, sweeps and carries, under backpressure."""
    for seed in (40, 41, 42):
        bench = Bench(dut)
        await bench.reset(start_clock=seed == 40, links=SHORT_LINKS)
        rng = random.Random(seed)
        stream = crowded_stream(rng, 4)
        stream.model.flush()
        await bench.run(stream.bundles, ready_chance=0.6 if seed % 2 else 1.0, flush=True, rng=rng)
        check(bench, stream.model)
        assert stream.model.early > 0 and stream.model.merges > 0, "the case filled no table or merged nothing"


def cluster_records(records):
    return [record for is_header, record in records if not is_header]


def members_of(record):
    fields = layout.decode_candidate(record)
    return tuple(fields[name] for name in ("members", "trial_lo", "trial_hi", "carried", "forced"))


@cocotb.test()
async def test_carried_unrelated_pulse(dut):
    """A pulse inside a carried cluster's trial and time range but near none of its recorded members stays apart."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(50))
    end = (INDEX + BLOCK) & MASK32

    # A level-0 drift of 12 samples a trial over trials 0 to 9, ending 34 samples before the block end
    drift = [end - 142 + 12 * trial for trial in range(10)]
    first = [[(0, drift[trial] << 4, 900 + trial)] for trial in range(10)] + [[]]
    stream.block_set(0, INDEX, first)

    # Next set: an unrelated pulse at trials 1 and 2, at the time the drift had at trial 8, and two
    # members that continue the drift, one of them linking through the recorded member a trial ahead
    second = [[] for _ in range(12)]
    second[1].append((0, drift[8] << 4, 700))
    second[2].append((0, drift[8] << 4, 710))
    second[7].append((0, (drift[8] + 10) << 4, 800))
    second[10].append((0, (drift[9] + 8) << 4, 810))
    stream.block_set(0, INDEX + BLOCK, second)
    await bench.run(stream.bundles)
    check(bench, stream.model)

    found = sorted(members_of(record) for record in cluster_records(bench.records))
    assert found == [(2, 1, 2, 0, 0), (12, 0, 10, 1, 0)], f"clusters (members, trials, carried, forced): {found}"


@cocotb.test()
async def test_drift_between_carried(dut):
    """A drift that continues one carried cluster through the box of another joins only the first."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(51))
    end = (INDEX + BLOCK) & MASK32

    # A at trials 2 to 4, and B drifting the other way over trials 6 to 10, all near the block end
    first = [[] for _ in range(12)]
    for trial in (2, 3, 4):
        first[trial].append((1, (end - 71) << 4, 600 + trial))
    for step, trial in enumerate(range(6, 11)):
        first[trial].append((1, (end - 1 - 15 * step) << 4, 500 + trial))
    stream.block_set(1, INDEX, first)

    # The drift passes through B's old box 19 or more samples from its members
    second = [[] for _ in range(12)]
    for step, trial in enumerate(range(3, 7)):
        second[trial].append((1, (end - 71 + 12 * step) << 4, 650 + trial))
    second[8].append((1, (end - 26) << 4, 550))
    stream.block_set(1, INDEX + BLOCK, second)
    await bench.run(stream.bundles)
    check(bench, stream.model)

    found = sorted(members_of(record) for record in cluster_records(bench.records))
    assert found == [(6, 6, 10, 1, 0), (7, 2, 6, 1, 0)], f"clusters (members, trials, carried, forced): {found}"


def fold_stream(rng, cells, trials):
    """Four unlinked entries around each cell centre, then one candidate that links all four."""
    stream = Stream(rng, links=SHORT_LINKS)
    base = (INDEX & MASK32) - 250
    rows = []
    for trial in range(trials):
        shift = 12 * (trial // 2)
        row = []
        for cell in range(cells):
            centre = base + 50 * cell + shift
            if trial % 2 == 0:
                for offset in (-5, 5):
                    for level in (0, 2):
                        row.append((level, (centre + offset) << 4, rng.randrange(100, 4000)))
            else:
                row.append((1, centre << 4, rng.randrange(100, 4000)))
        rng.shuffle(row)
        rows.append(row)
    stream.block_set(0, INDEX, rows, bank=1)
    return stream


@cocotb.test()
async def test_fold_storm(dut):
    """Back-to-back four-way merges: every fold takes one clock and removes an entry opened by an earlier candidate."""
    bench = Bench(dut)
    await bench.reset(links=SHORT_LINKS)
    stream = fold_stream(random.Random(52), 8, min(P["MFB_TRIALS"], TRIAL_CAP))
    folds = [0]
    watcher = cocotb.start_soon(count_high(dut, dut.u_table.fold_step, folds))
    clocks = await bench.run(stream.bundles)
    watcher.cancel()
    check(bench, stream.model)
    candidates = stream.model.candidates
    dut._log.info(
        "%d candidates, %d four-way merges, %d fold clocks, %d clocks in all (%.2f a candidate)",
        candidates, stream.model.merges, folds[0], clocks, clocks / candidates,
    )
    assert stream.model.merges >= 12, "the case made too few merges"
    assert folds[0] == stream.model.folds, f"{folds[0]} fold clocks, expected {stream.model.folds}"
    assert folds[0] <= candidates, "the folds cost more than one clock a candidate"


@cocotb.test()
async def test_record_full(dut):
    """More log words than a set may take: the entries that miss one close forced and are counted."""
    bench = Bench(dut)
    await bench.reset(links=SHORT_LINKS)
    rng = random.Random(53)
    stream = Stream(rng, links=SHORT_LINKS)
    end = (INDEX + BLOCK) & MASK32

    # 48 unlinked entries within reach of the next block, each extended in every trial
    positions = [end - 80 + 3 * step for step in range(24)]
    trial_count = 16 if clus_reference.record_size() < 16 * 48 // 2 else 40
    trials = []
    for _ in range(trial_count):
        row = [(level, position << 4, rng.randrange(3000)) for position in positions for level in (0, 2)]
        rng.shuffle(row)
        trials.append(row)
    stream.block_set(0, INDEX, trials)
    stream.block_set(0, INDEX + BLOCK, [[(2, (end + 2) << 4, 100)], []])
    stream.model.flush()
    await bench.run(stream.bundles, ready_chance=0.8, flush=True)
    check(bench, stream.model)
    assert stream.model.carry_full > 0, "no entry ran out of log room"
    forced = [record for record in cluster_records(bench.records) if layout.decode_candidate(record)["forced"]]
    assert len(forced) >= stream.model.carry_full, "a count without a forced cluster"


@cocotb.test()
async def test_fold_then_open_full_table(dut):
    """A merge in a full table frees an index that the very next candidate opens, with no early close."""
    bench = Bench(dut)
    await bench.reset(links=SHORT_LINKS)
    stream = Stream(random.Random(54), links=SHORT_LINKS)
    base = (INDEX & MASK32) - 260
    row = [(0, base << 4, 500), (0, (base + 4) << 4, 510)]
    row += [(0, (base + 10 + 4 * step) << 4, 520 + step) for step in range(62)]

    # back to back: a merge of the first two entries, an open into the freed index, then an early close
    row += [(0, (base + 2) << 4, 600), (0, (base + 300) << 4, 610), (0, (base + 310) << 4, 620)]
    stream.block_set(0, INDEX, [row, []])
    await bench.run(stream.bundles)
    check(bench, stream.model)
    assert stream.model.merges == 1 and stream.model.early == 1, (
        f"{stream.model.merges} merges and {stream.model.early} early closes, expected one of each"
    )


@cocotb.test()
async def test_deep_candidate_links_shallow_member(dut):
    """A member beyond its own level's horizon is still recorded, so a candidate two levels deeper links it."""
    bench = Bench(dut)
    await bench.reset()
    stream = Stream(random.Random(55))
    end = (INDEX + BLOCK) & MASK32
    shallow = LINKS[0] + ((P["MFB_TAPS"] - 1) << 2)

    # level-1 members just beyond the level-1 horizon at trials 5 and 6, and a level-2 member at trial 7
    first = [[] for _ in range(9)]
    first[5].append((1, (end - shallow - 24) << 4, 900))
    first[6].append((1, (end - shallow - 24) << 4, 910))
    first[7].append((2, (end - shallow - 14) << 4, 920))
    stream.block_set(0, INDEX, first)

    # a level-3 candidate of the next set at trial 5, within the link of the level-1 members only
    second = [[] for _ in range(8)]
    second[5].append((3, (end - shallow - 19) << 4, 800))
    stream.block_set(0, INDEX + BLOCK, second)
    await bench.run(stream.bundles)
    check(bench, stream.model)

    found = sorted(members_of(record) for record in cluster_records(bench.records))
    assert found == [(4, 5, 7, 1, 0)], f"clusters (members, trials, carried, forced): {found}"
