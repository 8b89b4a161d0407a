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


@cocotb.test()
async def test_overtaken_ring(dut):
    """The output held for long while spectra keep coming: windows whose ring positions were written
    again are dropped with the rest of their set, and no sent sample comes from overwritten data."""
    bench = SumBench(dut, seed=26)
    await bench.start()
    bench.ready = 0.0
    await bench.admit_blocks([0], 0, bench.block + bench.trials + 16, spacing=2)
    # the bank stays stalled while the ring moves on by more than its length
    await bench.admit_blocks([0], bench.block + bench.trials + 16, 2 * bench.ring, spacing=2)
    bench.ready = 1.0
    last = bench.newest[0]
    await bench.admit_blocks([0], last + 1, bench.block + bench.trials, spacing=spacing_for(bench, [0]))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    dropped = bench.counts.get("drop_overtake", 0)
    dut._log.info(f"sets sent {bench.counts.get('sets', 0)}, overtaken {dropped}, "
                  f"sets seen {[(index, len(trials)) for _, index, trials, _ in sets]}")
    bench.check(dropped >= 1, "no set was dropped for overtaking")
    bench.check(bench.counts.get("sets", 0) >= 1, "nothing was sent after the stall")
    bench.finish()


@cocotb.test()
async def test_read_error(dut):
    """A read error cuts its set before the first trial that needs the failed window; the trials
    before it are sent whole, and later sets are untouched."""
    bench = SumBench(dut, seed=27)
    await bench.start()
    subband = bench.subbands - 1
    row = 2
    first_trial = min(d for d in range(bench.trials) if bench.row_of(subband, d) == row)
    block_index = bench.block
    # a beat past the previous set's span, so only this set reads it
    failed_sample = bench.span_end(0) // 8 * 8 + 8 + 8 * bench.random.randrange(4)
    address = bench.address_of(0, bench.plan.base[subband] + row, failed_sample) & ~15
    bench.error_addresses = {address}
    last = 3 * bench.block + bench.trials + 8
    await bench.admit_blocks([0], 0, last + 1, spacing=spacing_for(bench, [0]))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    seen = {index: trials for _, index, trials, _ in sets}
    dut._log.info(f"failed window of sub-band {subband} row {row} from trial {first_trial}; sets "
                  f"{[(index, len(trials)) for index, trials in seen.items()]}, counters {bench.counts}")
    bench.check(seen.get(block_index) == list(range(first_trial)), f"set {block_index} sent {seen.get(block_index)}")
    bench.check(len(seen.get(0, [])) == bench.trials and len(seen.get(2 * bench.block, [])) == bench.trials,
                "a set beside the failed one is short")
    bench.check(bench.counts.get("drop_error", 0) == 1, "drop not counted once")
    bench.check(bench.counts.get("rerr", 0) >= 1, "read error not counted")
    bench.finish()


@cocotb.test()
async def test_restart_after_gap(dut):
    """A gap: the complete set before it is still sent, the open one is dropped and counted, and
    the first set at or after the restart carries the first-block flag."""
    bench = SumBench(dut, seed=28)
    await bench.start()
    spacing = spacing_for(bench, [0])
    before = 2 * bench.block + 88
    after = before + 100
    await bench.admit_blocks([0], 0, before + 1, spacing=spacing)
    await bench.admit_blocks([0], after, 3 * bench.block, spacing=spacing)
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    newest = bench.newest[0]
    first_new = (after + bench.block - 1) // bench.block
    want = [0, bench.block]
    k = first_new
    while bench.span_end(k * bench.block) <= newest // 8 * 8 - 1:
        want.append(k * bench.block)
        k += 1
    got = [index for _, index, _, _ in sets]
    flags = [restarts[0] for _, _, _, restarts in sets]
    dut._log.info(f"sets {got}, flags {flags}, counters {bench.counts}")
    bench.check(got == want, f"sets {got}, expected {want}")
    bench.check(flags == [1, 0, 1] + [0] * (len(want) - 3), f"first-block flags {flags}")
    bench.check(bench.counts.get("drop_restart", 0) == 1, "the open set was not counted once")
    bench.finish()


@cocotb.test()
async def test_restart_shares_a_beat(dut):
    """One beam with four trials from index 5T, then a restart flag one index after the span of block 6 ends.
    That span ends in slot 2 of a tile that the new run goes on filling, so block 6 is kept and its last fetch
    reads a beat whose upper samples belong to the new run. Block 7 is open and dropped."""
    bench = SumBench(dut, seed=33, trials=4, beams=1)
    await bench.start()
    spacing = spacing_for(bench, [0])
    first = 5 * bench.block
    kept_end = bench.span_end(6 * bench.block)
    await bench.admit_blocks([0], first, kept_end + 1 - first, spacing=spacing)
    bench.admit(0, kept_end + 1, restart=True)
    await bench.admit_blocks([0], kept_end + 2, 39, spacing=spacing)
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    got = [(index, restarts[0]) for _, index, _, restarts in sets]
    dut._log.info(f"sets {got}, counters {bench.counts}")
    bench.check(kept_end % 8 == 2, f"span of block 6 ends in slot {kept_end % 8}")
    bench.check(got == [(first, 1), (6 * bench.block, 0)], f"sets {got}")
    bench.check(full_trials(bench, sets), "a set is short")
    bench.check(bench.counts.get("drop_restart", 0) == 1, "the open set was not counted once")
    bench.finish()


@cocotb.test()
async def test_restart_to_lower_index(dut):
    """A restart to a lower index drops the open sets, and the new run's rows give its sets."""
    bench = SumBench(dut, seed=29)
    await bench.start()
    spacing = 2 * spacing_for(bench, [0])
    before = 2 * bench.block + 188
    await bench.admit_blocks([0], 0, before + 1, spacing=spacing)
    await bench.admit_blocks([0], 100, 2 * bench.block + 200, spacing=spacing)
    await bench.run_until_quiet()
    sets = bench.check_set_order_runs()
    got = [(index, restarts[0]) for _, index, _, restarts in sets]
    dut._log.info(f"sets {got}, counters {bench.counts}")
    bench.check(got == [(0, 1), (bench.block, 0), (bench.block, 1), (2 * bench.block, 0)], f"sets {got}")
    bench.check(bench.counts.get("drop_restart", 0) == 1, "the open set was not counted once")
    bench.finish()


@cocotb.test()
async def test_disable_cuts_set(dut):
    """A disable while a set is sent: the block in progress ends, the rest is dropped and counted
    once, no other set starts, and the unit goes idle."""
    bench = SumBench(dut, seed=30)
    await bench.start()

    def disable(env):
        if len(env.blocks) >= bench.trials + 3:
            env.enable = 0
            return True
        return False

    bench.hooks.append(disable)
    await bench.admit_blocks([0], 0, 3 * bench.block + bench.trials, spacing=spacing_for(bench, [0]))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    lengths = [len(trials) for _, _, trials, _ in sets]
    dut._log.info(f"set lengths {lengths}, counters {bench.counts}")
    bench.check(len(sets) == 2 and lengths[0] == bench.trials and lengths[1] in (3, 4), f"sets {lengths}")
    bench.check(bench.counts.get("drop_disable", 0) == 1, "the cut set was not counted once")
    bench.check(bench.counts.get("sets", 0) == 1, "sets counted")
    bench.check(int(dut.sum_idle.value) == 1, "not idle after the disable")
    bench.finish()


@cocotb.test()
async def test_lost_tile_and_swap(dut):
    """A failed tile drops the sets whose span meets it, and a mask swap drops the block before its
    boundary on every beam."""
    bench = SumBench(dut, seed=31)
    await bench.start()
    bench.lose_tile(0, bench.block + 40)
    for _ in range(10):
        await RisingEdge(dut.clk)
    bench.swap_at(4 * bench.block)
    beams = [0, 1]
    last = 4 * bench.block + bench.trials + 8
    await bench.admit_blocks(beams, 0, last + 1, spacing=spacing_for(bench, beams))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    got = sorted((beam, index) for beam, index, _, _ in sets)
    want = sorted([(0, 0), (0, 2 * bench.block), (1, 0), (1, bench.block), (1, 2 * bench.block)])
    dut._log.info(f"sets {got}, counters {bench.counts}")
    bench.check(got == want, f"sets {got}, expected {want}")
    bench.check(bench.counts.get("drop_error", 0) == 1, "lost tile drops")
    bench.check(bench.counts.get("drop_swap", 0) == 2, "swap drops")
    bench.finish()


@cocotb.test()
async def test_reset_mid_set(dut):
    """A reset while a set is summed and read closes every port, and after it the unit starts
    afresh from the plan it keeps, including spectra from the first clock after the reset."""
    bench = SumBench(dut, seed=32)
    await bench.start()
    await bench.admit_blocks([0], 0, bench.block + bench.trials + 8, spacing=spacing_for(bench, [0]))
    for _ in range(600):
        await RisingEdge(dut.clk)
    await bench.reset()
    bench.blocks = []
    bench.counts = {}
    bench.ring_index = {}
    # the derived plan values settle again before the first set can be ready
    last = 2 * bench.block + bench.trials + 8
    await bench.admit_blocks([0, 1], 5000, last + 1, spacing=spacing_for(bench, [0, 1]))
    await bench.run_until_quiet()
    sets = bench.check_set_order()
    want = expected_sets(bench, [0, 1], 5000 + last, first=5000)
    dut._log.info(f"sets after the reset {set_keys(sets)}")
    bench.check(set_keys(sets) == want, f"sets {set_keys(sets)} differ from {want}")
    bench.finish()
