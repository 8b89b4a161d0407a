"""Second-stage unit tests."""

import cocotb
from cocotb.triggers import RisingEdge

from sum_bench import SumBench

# One output sample a clock while the output takes them, over a block set's samples
SAMPLE_RATE_TARGET = 0.95


def expected_sets(bench, beams, last_index, first=0):
    """The block sets of every beam whose span ends at or before the last written-through index."""
    written = last_index // 8 * 8 - 1 if last_index % 8 != 7 else last_index
    sets = []
    k = (first + bench.block - 1) // bench.block
    while bench.span_end(k * bench.block) <= written:
        for beam in beams:
            sets.append((beam, k * bench.block))
        k += 1
    return sets


def set_keys(sets):
    return [(beam, index) for beam, index, _, _ in sets]


def full_trials(bench, sets):
    return all(trials == list(range(bench.trials)) for _, _, trials, _ in sets)


def spacing_for(bench, beams):
    """Clocks between indices, so that the sum keeps up with every active beam."""
    return max(4, (len(beams) * bench.trials * (bench.block + 8)) // bench.block + 4)


@cocotb.test()
async def test_sets_exact(dut):
    """Both beams from index 0: every block set in order, every sample the direct sum over the
    sub-bands, the first set flagged as a first block."""
    bench = SumBench(dut, seed=21)
    await bench.start()
    beams = list(range(bench.active_beams)) if bench.build_name == "small" else [0, 1]
    last = 3 * bench.block + bench.trials + 40
    await bench.admit_blocks(beams, 0, last + 1, spacing=spacing_for(bench, beams))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    want = expected_sets(bench, beams, last)
    bench.check(set_keys(sets) == want, f"sets {set_keys(sets)} differ from {want}")
    bench.check(full_trials(bench, sets), "a set is short")
    flags = {(beam, index): restarts[0] for beam, index, _, restarts in sets}
    bench.check(all(flags[key] == int(key[1] == 0) for key in flags), f"first-block flags {flags}")
    bench.check(bench.counts.get("sets", 0) == len(want), f"{bench.counts.get('sets', 0)} sets counted")
    rate = bench.samples_out / max(1, bench.busy_clocks)
    dut._log.info(f"sets {len(sets)}, samples {bench.samples_out}, read beats {bench.read_beats} in "
                  f"{bench.read_bursts} bursts, counters {bench.counts}")
    bench.finish()


@cocotb.test()
async def test_sample_rate(dut):
    """With the output always ready, the samples of a block set come one a clock."""
    bench = SumBench(dut, seed=22)
    await bench.start()
    beams = [0]
    last = bench.block + bench.trials + 16
    for index in range(last + 1):
        bench.admit(0, index)
    starts = {}

    def first_sample(env):
        if env.blocks and "first" not in starts:
            starts["first"] = env.blocks[0].cycle
        return "first" in starts

    bench.hooks.append(first_sample)
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    want = expected_sets(bench, beams, last)
    bench.check(set_keys(sets) == want, f"sets {set_keys(sets)} differ from {want}")
    total = len(bench.blocks) * bench.block
    span = bench.blocks[-1].cycle - bench.blocks[0].cycle + bench.block if bench.blocks else 1
    rate = total / span
    dut._log.info(f"block set of {len(bench.blocks)} blocks: {total} samples in {span} clocks, "
                  f"{rate:.4f} a clock (target {SAMPLE_RATE_TARGET})")
    bench.check(rate >= SAMPLE_RATE_TARGET, f"sample rate {rate:.4f} below {SAMPLE_RATE_TARGET}")
    bench.finish()


@cocotb.test()
async def test_output_stalls_and_slow_memory(dut):
    """Random output stalls, read-channel gaps and 200-clock reads change no sample."""
    bench = SumBench(dut, seed=23)
    bench.ready = 0.7
    bench.ar_ready = 0.5
    bench.r_gap = 0.3
    bench.latency = 200
    bench.offset = 100
    bench.shift = 1
    await bench.start()
    beams = [0, 1]
    last = 2 * bench.block + bench.trials + 8
    await bench.admit_blocks(beams, 0, last + 1, spacing=2 * spacing_for(bench, beams))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    want = expected_sets(bench, beams, last)
    bench.check(set_keys(sets) == want, f"sets {set_keys(sets)} differ from {want}")
    bench.check(full_trials(bench, sets), "a set is short")
    bench.finish()


@cocotb.test()
async def test_narrowest_band(dut):
    """The narrowest supported band, where a row's offsets move furthest and windows are longest."""
    bench = SumBench(dut, seed=24, frequency=100 * 64 if True else None)
    dut._log.info(f"plan window {bench.plan.window} beats, cache {bench.cache}")
    bench.check(bench.plan.window <= bench.cache, "the plan's window does not fit the cache")
    await bench.start()
    beams = [0]
    last = 2 * bench.block + bench.trials + 8
    await bench.admit_blocks(beams, 0, last + 1, spacing=spacing_for(bench, beams))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    want = expected_sets(bench, beams, last)
    bench.check(set_keys(sets) == want, f"sets {set_keys(sets)} differ from {want}")
    bench.check(bench.counts.get("plan_err", 0) == 0, "plan errors at the narrowest band")
    bench.finish()


@cocotb.test()
async def test_saturation(dut):
    """A large shift-free sum with a negative offset saturates, and each clamped sample counts."""
    bench = SumBench(dut, seed=25)
    bench.offset = 0
    bench.shift = 0
    await bench.start()
    last = bench.block + bench.trials + 8
    for index in range(last + 1):
        bench.admit(0, index)
    bench.offset = (1 << 24) - 1
    await bench.run_until_quiet()
    clamped = sum(1 for block in bench.blocks for sample in block.samples if sample == -32768)
    dut._log.info(f"clamped samples {clamped}, counted {bench.counts.get('saturate', 0)}")
    bench.check(clamped > 0 and bench.counts.get("saturate", 0) == clamped, "saturation count")
    bench.finish()
