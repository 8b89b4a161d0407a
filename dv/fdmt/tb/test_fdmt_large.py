"""A short run of the large build with one beam and few trials, with the input-rate and memory-port figures."""

import cocotb

from fdmt_env import FdmtBench
from mfb_fdmt_model import make_plan
from fdmt_stimulus import Spectra

# Plan budgets at 384 MHz: one index set every 64 us sample, and a tenth and a half of the port
SAMPLE_CLOCKS = 24_576
SHARE_CLOCKS = 3_072
PORT_BUDGET = 0.15
WORST_TOP = 2264


@cocotb.test()
async def test_large_short_run(dut):
    """One beam, four trials, the band whose plan has the most rows, blocks compared with the model."""
    bench = FdmtBench(dut, seed=41, write_latency=100, read_latency=100, max_cycles=4_000_000)
    build = await bench.start()
    await bench.configure(top=WORST_TOP, beams=1, trials=4)
    count = build.block + bench.trials + 8
    spectra = Spectra(build, 41, count)
    first_clock = bench.cycle
    bench.send_indices(0, count, spectra)
    await bench.drain(limit=4_000_000)
    bench.compare()
    await bench.check_counters()
    clocks = bench.cycle - first_clock

    # per beam spectrum, from the absorbed interval that the specification gives for this plan
    per_spectrum = bench.plan.totals[0] + 64
    bench.figure(f"F {WORST_TOP}, {bench.trials} trials: {len(bench.observed_sets())} block sets sent, "
                 f"{len(bench.sink.blocks)} blocks compared sample for sample")
    bench.figure(f"input: {count} spectra at one every {bench.interval()} clocks with tready low on "
                 f"{bench.source.not_ready} beats, CNT_OVERFLOW {bench.model.counters['CNT_OVERFLOW']}; stage 1 "
                 f"takes at most {per_spectrum} clocks a spectrum at this plan against a share of {SHARE_CLOCKS}")
    if per_spectrum > SHARE_CLOCKS:
        bench.miss(f"stage 1 needs {per_spectrum} clocks a spectrum, above the {SHARE_CLOCKS}-clock share")
    if bench.model.counters["CNT_OVERFLOW"] or bench.source.not_ready:
        bench.miss("input lost at the absorbed interval")

    # the same bound at full size, from the plan with every trial at the widest band
    full_plan = make_plan(build.channels, build.trials, build.levels, build.block, WORST_TOP)
    full_spectrum = full_plan.totals[0] + 64
    bench.figure(f"at full size (F {WORST_TOP}, {build.trials} trials, {build.beams} beams): stage 1 bound "
                 f"{full_spectrum} clocks a spectrum against a share of {SHARE_CLOCKS}, index sets absorbed every "
                 f"{build.beams * full_spectrum} clocks against one sample interval of {SAMPLE_CLOCKS}")
    if full_spectrum > SHARE_CLOCKS:
        bench.miss(f"stage 1 bound {full_spectrum} clocks above the {SHARE_CLOCKS}-clock share at full size")

    # memory port in steady state: a row beat a tile on W, each row's window once a block on R
    measured_writes = bench.memory.write_beats / count
    planned_writes = bench.plan.totals[build.levels] / 8
    bench.figure(f"memory port in this run: {bench.memory.write_beats} write and {bench.memory.read_beats} read "
                 f"beats in {clocks} clocks, {measured_writes:.1f} write beats a spectrum against "
                 f"{planned_writes:.1f} planned")
    writes = full_plan.totals[build.levels] / 8 * build.beams
    reads = sum(full_plan.windows.values()) / build.block * build.beams
    share = (writes + reads) / SAMPLE_CLOCKS
    bench.figure(f"memory port at full size ({build.beams} beams, {build.trials} trials, one index every "
                 f"{SAMPLE_CLOCKS} clocks): {writes:.0f} write and {reads:.0f} read beats an index, {share:.1%} of "
                 f"the port against {PORT_BUDGET:.0%}")
    if share > PORT_BUDGET:
        bench.miss(f"memory port at {share:.1%} against {PORT_BUDGET:.0%}")
    if abs(measured_writes - planned_writes) > 1:
        bench.miss(f"{measured_writes:.1f} write beats a spectrum against {planned_writes:.1f} planned")
    if bench.source.not_ready:
        bench.miss(f"tready low on {bench.source.not_ready} beats")
    bench.report("short run")
