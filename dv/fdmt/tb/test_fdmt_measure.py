"""Measured input rate, memory port, stage-2 pace, latency and sensitivity of the front end, on either build."""

import os
import time

import cocotb
import numpy as np

from fdmt_env import BASE, FdmtBench
from fdmt_stimulus import Spectra
from mfb_fdmt_model import ROWS_CAP, make_plan, stage1, stage2
from mfb_fdmt_model.sensitivity import judge, place_pulses, pulse_spectra, summary, trial_terms, unscaled

# One 64 us sample interval at 384 MHz, and the plan's budget for the memory port in the large build
SAMPLE_CLOCKS = 24_576
PORT_BUDGET = 0.15
MEMORY_LATENCY = 100
TILE = 8

# The band whose plan has the most initialization rows, so the slowest stage 1 (the specification's capacities)
WORST_TOP = {"large": 2264, "small": 419}
INPUT_INDICES = max(16, int(os.environ.get("MFB_FDMT_INDICES", "24")))
INPUT_BLOCKS = 4

# Pulse runs: active beams, blocks and pulses per block and beam. The large build sends one beam's spectra for one
# block set, which already takes about 5.4 million clocks.
PULSE_RUN = {"large": (1, 1, 40), "small": (2, 4, 6)}
PULSE_SHIFT = {"large": 5, "small": 0}
PROGRESS_CLOCKS = 250_000


def measure_line(bench, text):
    print(f"MEASURE fdmt {bench.build.name}: {text}")


def report(bench, name):
    for text in bench.figures:
        measure_line(bench, f"{name}: {text}")
    for text in bench.misses:
        measure_line(bench, f"{name}: miss: {text}")
    bench.report(name)


class OutputTimes:
    """Clock of every header and of the first and last data beat of every block, in the order they leave."""

    def __init__(self, bench):
        self.bench = bench
        self.blocks = []  # [header, first data beat, last data beat]
        bench.sink.listeners.append(self.take)

    def take(self, tdata, tuser, tlast):
        cycle = self.bench.cycle
        if tuser & 1:
            self.blocks.append([cycle, None, None])
        elif self.blocks:
            if self.blocks[-1][1] is None:
                self.blocks[-1][1] = cycle
            if tlast:
                self.blocks[-1][2] = cycle


def progress(bench, total):
    started = time.time()

    def step(cycle, in_reset):
        if cycle % PROGRESS_CLOCKS == 0:
            bench.log.info("clock %d of about %d, %.0f s, %d input beats, %d write and %d read beats, %d blocks out",
                           cycle, total, time.time() - started, len(bench.source.accepted), bench.memory.write_beats,
                           bench.memory.read_beats, len(bench.sink.blocks))
    bench.ticker.add(step)


def header_clock(bench, beam, index):
    """Clock at which the header of a sent spectrum was accepted."""
    position = bench.sent_spectra[(beam, index)] - bench.build.data_beats - 1
    return bench.source.accepted[position][0]


def last_beat_clock(bench, beam, index):
    return bench.source.accepted[bench.sent_spectra[(beam, index)] - 1][0]


def beats_between(bench, start, end):
    """Write beats completed and read beats requested in clocks start .. end - 1."""
    writes = sum(1 for cycle, _, _, _ in bench.memory.writes if start <= cycle < end)
    reads = sum(beats for cycle, _, beats, _ in bench.memory.reads if start <= cycle < end)
    return writes, reads


def check_rows(bench, values, count):
    """Every level-K row sample still in its ring against the model's stage 1, where the row's spectra are all
    from this run (row j at index t sums spectra t - j to t)."""
    build = bench.build
    plan = bench.plan
    capacity = ROWS_CAP[build.name]
    rows_k = capacity[build.levels]
    compared = 0
    for beam in range(bench.beams):
        rows, kept, _ = stage1(plan, values(beam), capacity)
        number = 0
        for s, block in enumerate(rows):
            for j in range(kept[s]):
                ring = BASE + (beam * rows_k + number + j) * 2 * build.ring
                for t in range(max(j, count - build.ring), count):
                    address = ring + (t % build.ring) * 2
                    word = bench.memory.words.get(address & ~15)
                    seen = None if word is None else word >> (16 * (t % TILE)) & 0xFFFF
                    if seen != block[j][t]:
                        bench.error(f"beam {beam} row {number + j} (sub-band {s}, row {j}) at index {t}: memory holds "
                                    f"{seen}, the model {block[j][t]}")
                        return compared
                    compared += 1
            number += len(block)
    return compared


def set_figures(bench, times, closing_of):
    """Stage-2 pace and latency of every sent block set. Returns the sets with their clocks."""
    build = bench.build
    observed = bench.observed_sets()
    position = 0
    sets = []
    for item in observed:
        clocks = times.blocks[position:position + len(item["blocks"])]
        position += len(item["blocks"])
        closing = closing_of(item)
        sets.append({"item": item, "clocks": clocks, "accepted": last_beat_clock(bench, item["beam"], closing)})

    # clocks per output trial, from header to header within each set
    paces = []
    steps = []
    for entry in sets:
        headers = [clock[0] for clock in entry["clocks"]]
        if len(headers) > 1:
            paces.append((headers[-1] - headers[0]) / (len(headers) - 1))
            steps += list(np.diff(headers))
    budget = build.block + 4
    if paces:
        bench.figure(f"stage 2: {np.mean(paces):.1f} clocks per output trial on average over {len(sets)} block sets "
                     f"({min(steps)} to {max(steps)} from header to header), against the specification's "
                     f"T + 4 = {budget}")
        if np.mean(paces) > budget:
            bench.miss(f"stage 2 takes {np.mean(paces):.1f} clocks per trial, above T + 4 = {budget}")
    else:
        bench.miss("no block set of two or more trials to time stage 2 on")

    # latency from the set's closing spectrum, with the sending time of any set ahead of it
    bound = bench.latency_bound()
    worst = None
    for number, entry in enumerate(sets):
        accepted = entry["accepted"]
        ahead = sum(other["clocks"][-1][2] - max(other["clocks"][0][0], accepted) for other in sets[:number]
                    if other["clocks"][-1][2] > accepted)
        header = entry["clocks"][0][0] - accepted
        sample = entry["clocks"][0][1] - accepted
        margin = bound + ahead - header
        if worst is None or margin < worst[0]:
            worst = (margin, header, sample, ahead, entry["item"])
        if header > bound + ahead:
            item = entry["item"]
            bench.miss(f"block set {item['index'] // build.block} of beam {item['beam']}: first header {header} clocks "
                       f"after its closing spectrum, above the bound {bound} plus {ahead} for the sets ahead")
    if worst:
        headers = [entry["clocks"][0][0] - entry["accepted"] for entry in sets]
        samples = [entry["clocks"][0][1] - entry["accepted"] for entry in sets]
        margin, header, sample, ahead, item = worst
        bench.figure(f"latency from the closing spectrum's last beat: first header {min(headers)} to {max(headers)} "
                     f"clocks, first output sample {min(samples)} to {max(samples)} clocks; the specification's bound "
                     f"{bound} (L = {MEMORY_LATENCY}) plus the sending time of sets ahead, least margin {margin} "
                     f"(set {item['index'] // build.block} of beam {item['beam']}, {header} clocks, {ahead} for sets "
                     f"ahead)")

        # The plan counts from the block's last band-top spectrum, and the spectra up to the closing one arrive
        # one every sample interval on the sky, whatever this run's interval
        waits = [(entry["item"]["index"] // build.block, entry["clocks"][0][1] - entry["accepted"]) for entry in sets]
        periods = max((closing_of(entry["item"]) - (k + 1) * build.block + 1) * SAMPLE_CLOCKS + wait
                      for entry, (k, wait) in zip(sets, waits)) / (build.block * SAMPLE_CLOCKS)
        bench.figure(f"first output sample at most {periods:.3f} block periods after the block's last band-top "
                     f"spectrum with one index every {SAMPLE_CLOCKS} clocks, against the plan's 2")
        if periods > 2:
            bench.miss(f"first output sample {periods:.3f} block periods after the block's last band-top spectrum")
    return sets


async def input_run(dut, absorbed=False):
    """Every active beam's spectrum of each index back to back at one beat a clock, with 100-cycle memory latency
    and the bank's ready never low, at the specification's absorbed interval or at one index set every sample."""
    bench = FdmtBench(dut, seed=61, write_latency=MEMORY_LATENCY, read_latency=MEMORY_LATENCY,
                      max_cycles=4_000_000)
    build = await bench.start()
    top = WORST_TOP[build.name]
    await bench.configure(top=top)
    if build.large_build:
        interval = bench.interval() if absorbed else SAMPLE_CLOCKS
        count = INPUT_INDICES // TILE * TILE
    else:
        interval = bench.interval()
        count = (INPUT_BLOCKS * build.block + bench.trials - 2 | TILE - 1) + 1
    spectra = Spectra(build, 61, count)
    times = OutputTimes(bench)
    progress(bench, count * interval)

    started = time.time()
    first_clock = bench.cycle
    bench.send_indices(0, count, spectra, interval=interval)
    await bench.drain(limit=4_000_000)
    clocks = bench.cycle - first_clock
    bench.compare()
    await bench.check_counters()
    compared = check_rows(bench, lambda beam: spectra.values[beam], count)

    # input
    overflow = bench.model.counters["CNT_OVERFLOW"]
    spectra_in = bench.model.counters["CNT_SPECTRA"]
    bench.figure(f"input: F {top}, {bench.beams} beams of {build.channels} channels, {bench.trials} trials, {count} "
                 f"indices, one set every {interval} clocks ({bench.beams * (build.data_beats + 1)} beats back to "
                 f"back), {len(bench.source.accepted)} beats, tready low on {bench.source.not_ready}, "
                 f"{spectra_in} spectra admitted, CNT_OVERFLOW {overflow}")
    if bench.source.not_ready:
        bench.miss(f"tready low on {bench.source.not_ready} offered beats")
    if overflow or spectra_in != count * bench.beams:
        bench.miss(f"{count * bench.beams - spectra_in} spectra not admitted, CNT_OVERFLOW {overflow}")
    bench.figure(f"{compared} level-{build.levels} row samples in memory equal to the model's stage 1, "
                 f"{len(bench.sink.blocks)} blocks equal to the model")

    # memory port over whole tiles, or over whole block periods once blocks come out
    blocks = [(index + build.block + bench.trials - 2) | TILE - 1 for index in range(0, count, build.block)]
    blocks = [closing for closing in blocks if closing < count]
    if len(blocks) >= 2:
        start, end = last_beat_clock(bench, 0, blocks[0]), last_beat_clock(bench, 0, blocks[-1])
        span = f"{len(blocks) - 1} block periods"
        indices = blocks[-1] - blocks[0]
        writes, reads = beats_between(bench, start, end)
    else:
        # Stage 1 lags the input by up to a set at the absorbed interval, so a tile's writes are told by their
        # address and the clocks are those of the indices that the tiles hold
        indices = (count - TILE) // TILE * TILE
        start = header_clock(bench, 0, TILE)
        end = start + indices * interval
        span = f"{indices // TILE} whole tiles"
        ring_bytes = 2 * build.ring
        writes = sum(1 for _, address, _, _ in bench.memory.writes
                     if TILE <= (address - BASE) % ring_bytes // 16 * TILE < TILE + indices)
        reads = 0
    share = (writes + reads) / (end - start)
    planned = bench.beams * bench.plan.totals[build.levels] / TILE
    bench.figure(f"memory port in steady state ({span}, {end - start} clocks): {writes} write and {reads} read "
                 f"beats, {share:.2%} of the port against the plan's {PORT_BUDGET:.0%}; {writes / indices:.1f} write "
                 f"beats an index against {planned:.1f} from the plan")
    if share > PORT_BUDGET:
        bench.miss(f"memory port at {share:.2%} against {PORT_BUDGET:.0%}")
    if abs(writes / indices - planned) > 0.5:
        bench.miss(f"{writes / indices:.1f} write beats an index against {planned:.1f} from the plan")
    if blocks:
        set_figures(bench, times, lambda item: (item["index"] + build.block + bench.trials - 2) | TILE - 1)
    bench.figure(f"{clocks} clocks simulated in {time.time() - started:.0f} s")
    report(bench, "input at the absorbed interval" if absorbed else "full-rate input")


@cocotb.test()
async def test_full_rate_input(dut):
    """The build's full rate: one index set every 64 us sample interval with 8 beams and every trial in the large
    build, and the absorbed interval of the specification in the small one."""
    await input_run(dut)


def pulse_run(build):
    """Pulses of the pulse runs on every active beam: the band, the shift, the closing spectrum of every block, and
    the placed pulses and spectra of each beam."""
    beams, blocks, per_block = PULSE_RUN[build.name]
    trials = build.trials
    closing = [(k * build.block + build.block + trials - 2) | TILE - 1 for k in range(blocks)]
    count = closing[-1] + 1
    top = WORST_TOP[build.name]
    rng = np.random.default_rng(67)
    placed = [place_pulses(build.block, trials, blocks, per_block, rng) for _ in range(beams)]
    values = [pulse_spectra(top, build.channels, count, placed[beam]) for beam in range(beams)]
    return top, PULSE_SHIFT[build.name], closing, placed, values


@cocotb.test()
async def test_pulse_block_sets(dut):
    """Dispersed pulses on a flat baseline, every trial of every block set, at the absorbed interval with 100-cycle
    memory latency: the output equals the model, and stage 2's pace, the latency and the reads of a block set are
    measured. The large build runs one beam and one block set with all 1,024 trials."""
    bench = FdmtBench(dut, seed=67, write_latency=MEMORY_LATENCY, read_latency=MEMORY_LATENCY,
                      max_cycles=12_000_000)
    build = await bench.start()
    beams, blocks, _ = PULSE_RUN[build.name]
    top, shift, closing, _, values = pulse_run(build)
    await bench.configure(top=top, beams=beams, shift=shift)
    count = closing[-1] + 1
    times = OutputTimes(bench)
    progress(bench, count * bench.interval() + blocks * beams * bench.trials * (build.block + 4))

    started = time.time()
    first_clock = bench.cycle
    bench.send_indices(0, count, lambda beam, index: values[beam][:, index])
    await bench.drain(limit=12_000_000)
    clocks = bench.cycle - first_clock
    bench.compare()
    await bench.check_counters()
    bench.figure(f"F {top}, {beams} beams, {bench.trials} trials, {count} indices one set every {bench.interval()} "
                 f"clocks: {len(bench.observed_sets())} block sets, {len(bench.sink.blocks)} blocks equal to the "
                 f"model, tready low on {bench.source.not_ready}, CNT_OVERFLOW {bench.model.counters['CNT_OVERFLOW']}")
    if bench.source.not_ready or bench.model.counters["CNT_OVERFLOW"]:
        bench.miss("input lost at the absorbed interval")
    if len(bench.observed_sets()) != beams * blocks:
        bench.miss(f"{len(bench.observed_sets())} block sets sent of {beams * blocks}")

    sets = set_figures(bench, times, lambda item: closing[item["index"] // build.block])

    # reads of a block set, and the port share of eight beams at one index every sample interval
    reads = bench.memory.read_beats / max(1, len(sets))
    planned_reads = sum(bench.plan.windows.values())
    writes = bench.memory.write_beats / (count * beams)
    share = build.beams * (writes + reads / build.block) / SAMPLE_CLOCKS
    bench.figure(f"memory: {reads:.0f} read beats a block set (the plan's windows hold {planned_reads}), "
                 f"{writes:.1f} write beats a spectrum; for {build.beams} beams at one index every {SAMPLE_CLOCKS} "
                 f"clocks that is {share:.2%} of the port against the plan's {PORT_BUDGET:.0%}")
    if share > PORT_BUDGET:
        bench.miss(f"memory port at {share:.2%} against {PORT_BUDGET:.0%}")
    bench.figure(f"{clocks} clocks simulated in {time.time() - started:.0f} s")
    report(bench, "pulse block sets")


@cocotb.test()
async def test_pulse_sensitivity(dut):
    """The pulses of test_pulse_block_sets peak within one trial of their own at 90% or more of the float
    dedispersion's S/N. The block sets are the model's, which that case finds equal to the block's output, so the
    block runs only to give its build."""
    bench = FdmtBench(dut, seed=67)
    build = await bench.start()
    beams, blocks, per_block = PULSE_RUN[build.name]
    top, shift, _, placed, values = pulse_run(build)
    plan = make_plan(build.channels, build.trials, build.levels, build.block, top)
    terms = trial_terms(plan, build.trials)

    # each block set as the model makes it, with the capacities of the build and no output offset
    verdicts = []
    for beam in range(beams):
        for k in range(blocks):
            spectra = values[beam][:, k * build.block:k * build.block + build.block + build.trials - 1]
            rows, kept, _ = stage1(plan, spectra, ROWS_CAP[build.name])
            samples, _, _, _ = stage2(plan, rows, build.trials, build.cache_beats, 0, shift, kept)
            mine = [pulse for pulse in placed[beam] if pulse.block == k]
            verdicts += judge(plan, terms, unscaled(samples, 0, shift), spectra, mine, build.block)
    bench.figure(f"sensitivity, F {top}: {summary(verdicts)}")
    for verdict in verdicts:
        if not verdict.met:
            bench.miss(verdict.describe(top))
    if len(verdicts) < beams * blocks * per_block:
        bench.miss(f"{len(verdicts)} pulses judged of {beams * blocks * per_block}")
    report(bench, "pulse sensitivity")
