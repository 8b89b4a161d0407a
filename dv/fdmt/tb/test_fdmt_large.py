"""A short run of the large build with one beam and few trials. The full-size figures come from make measure-fdmt."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra

# Each beam's share of one 64 us sample interval at 384 MHz
SHARE_CLOCKS = 3_072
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

    # memory port: a row beat a tile on W
    measured_writes = bench.memory.write_beats / count
    planned_writes = bench.plan.totals[build.levels] / 8
    bench.figure(f"memory port in this run: {bench.memory.write_beats} write and {bench.memory.read_beats} read "
                 f"beats in {clocks} clocks, {measured_writes:.1f} write beats a spectrum against "
                 f"{planned_writes:.1f} planned")
    if abs(measured_writes - planned_writes) > 1:
        bench.miss(f"{measured_writes:.1f} write beats a spectrum against {planned_writes:.1f} planned")
    if bench.source.not_ready:
        bench.miss(f"tready low on {bench.source.not_ready} beats")
    bench.report("short run")
