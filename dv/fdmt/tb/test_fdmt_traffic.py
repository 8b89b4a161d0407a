"""Dispersed pulses at the widest and the narrowest band, a single pulse, and full-rate input, on the small build."""

import cocotb
import numpy as np

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra, peak_trial

PULSE_TRIALS = (0, 3, 8, 15)


async def pulses_at(dut, factor, seed):
    bench = FdmtBench(dut, seed=seed)
    build = await bench.start()
    top = factor * build.channels
    await bench.configure(top=top)
    blocks = 4
    count = blocks * build.block + build.trials + 8
    spectra = Spectra(build, seed, count)

    # pulses at several trials, spread over block positions and both beams
    placed = []
    for number, trial in enumerate(PULSE_TRIALS):
        for beam in range(bench.beams):
            arrival = (number * build.block + 37 + 61 * beam + 29 * number) % (blocks * build.block - 20) + 0.3
            spectra.add_pulse(beam, top, trial, arrival)
            placed.append((beam, trial, arrival))

    bench.send_indices(0, count, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    bench.figure(f"F {top}: {len(bench.observed_sets())} block sets of {bench.trials} trials sent, "
                 f"{len(bench.sink.blocks)} blocks compared sample for sample")
    for beam, trial, arrival in placed:
        found = peak_trial(bench.model.sets, bench.plan, beam, arrival, bench.trials)
        bench.figure(f"pulse beam {beam} trial {trial} at {arrival:.1f}: peak at trial {found}")
        if found is None or abs(found - trial) > 1:
            bench.miss(f"F {top}, pulse of trial {trial} on beam {beam} at {arrival:.1f} peaks at trial {found}")
    bench.report(f"dispersed pulses at F = {factor} N_f")


@cocotb.test()
async def test_pulses_widest_band(dut):
    """Pulses at trials 0 to 15 at the widest band (bottom at half the top), both beams."""
    await pulses_at(dut, 2, 11)


@cocotb.test()
async def test_pulses_narrowest_band(dut):
    """The same at the narrowest band (bottom at 0.99 of the top), where windows are widest."""
    await pulses_at(dut, 100, 12)


@cocotb.test()
async def test_single_pulse(dut):
    """One dispersed pulse on one beam and one block set, short enough to run on the netlist."""
    bench = FdmtBench(dut, seed=14)
    build = await bench.start()
    top = 2 * build.channels
    await bench.configure(top=top, beams=1)
    count = build.block + build.trials + 8
    spectra = Spectra(build, 14, count)
    trial = 8
    arrival = 101.3
    spectra.add_pulse(0, top, trial, arrival)
    first_clock = bench.cycle
    bench.send_indices(0, count, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    bench.figure(f"{count} spectra, {len(bench.sink.blocks)} blocks compared sample for sample in "
                 f"{bench.cycle - first_clock} clocks")
    found = peak_trial(bench.model.sets, bench.plan, 0, arrival, bench.trials)
    bench.figure(f"pulse of trial {trial} at {arrival:.1f}: peak at trial {found}")
    if not bench.observed_sets():
        bench.miss("no block set sent")
    if found is None or abs(found - trial) > 1:
        bench.miss(f"pulse of trial {trial} peaks at trial {found}")
    bench.report("single dispersed pulse")


@cocotb.test()
async def test_full_rate(dut):
    """Each index's spectra back to back at one beat a clock, index sets at the absorbed interval, 100-cycle memory
    latency and the bank's ready never low."""
    bench = FdmtBench(dut, seed=13, write_latency=100, read_latency=100)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7)
    count = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 13, count)
    first_clock = bench.cycle
    bench.send_indices(0, count, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()

    clocks = bench.cycle - first_clock
    interval = bench.interval()
    bench.figure(f"{count} indices of {bench.beams} beams, sets {interval} clocks apart "
                 f"(spec: ACTIVE.beams * (PLAN_ROWS[0] + 64)), {len(bench.source.accepted)} input beats, "
                 f"tready low on {bench.source.not_ready} offered beats")
    bench.figure(f"memory port: {bench.memory.write_beats} write and {bench.memory.read_beats} read beats in "
                 f"{clocks} clocks ({(bench.memory.write_beats + bench.memory.read_beats) / clocks:.1%} of one beat a "
                 f"clock)")
    overflow = bench.model.counters["CNT_OVERFLOW"]
    bench.figure(f"CNT_OVERFLOW {overflow}, block sets sent {len(bench.observed_sets())}")
    # latency, with the sending time of the sets ahead
    entries = bench.set_latencies()
    bound = bench.latency_bound()
    alone = [entry for entry in entries if not entry["sets_ahead"]]
    behind = [entry for entry in entries if entry["sets_ahead"]]
    for entry in entries:
        item = entry["item"]
        if entry["latency"] > bound + entry["ahead"]:
            bench.miss(f"block set {item['index'] // build.block} of beam {item['beam']}: first header "
                       f"{entry['latency']} clocks after its closing spectrum, above the bound {bound} plus "
                       f"{entry['ahead']} for {entry['sets_ahead']} sets ahead")
    if alone:
        latencies = [entry["latency"] for entry in alone]
        bench.figure(f"first header after the closing spectrum, no set ahead: {min(latencies)} to "
                     f"{max(latencies)} clocks over {len(alone)} sets, bound {bound}")
        if max(latencies) > bound:
            bench.miss(f"latency {max(latencies)} clocks with no set ahead, above the bound of {bound}")
    else:
        bench.miss("no set without a set ahead of it to check the bound on")
    # the allowance for sets ahead is the sending time, held to A (T + 4) a set
    sending = [other["end"] - other["blocks"][0][0] + 1 for other in bench.observed_sets()]
    budget = bench.trials * (build.block + 4)
    if sending and max(sending) > budget:
        bench.miss(f"a block set took {max(sending)} clocks to send, above A (T + 4) = {budget}")
    if behind:
        worst = max(behind, key=lambda entry: entry["latency"] - entry["ahead"])
        bench.figure(f"first header behind other sets: {min(entry['latency'] for entry in behind)} to "
                     f"{max(entry['latency'] for entry in behind)} clocks over {len(behind)} sets, at most "
                     f"{worst['latency'] - worst['ahead']} after taking off the sending time of the sets ahead "
                     f"({worst['ahead']} clocks for {worst['sets_ahead']}), bound {bound}; a set takes "
                     f"{min(sending)} to {max(sending)} clocks to send, A (T + 4) = {budget}")
    if bench.source.not_ready:
        bench.miss(f"tready low on {bench.source.not_ready} beats")
    if not np.all([len(item["blocks"]) == bench.trials for item in bench.observed_sets()]):
        bench.miss("a block set was sent short")
    bench.report("full-rate input")
