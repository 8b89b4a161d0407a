"""Second-stage tests on the large build, with few beams and trials."""

import cocotb

from sum_bench import SumBench
from test_fdmt_sum import SAMPLE_RATE_TARGET, expected_sets, set_keys

# A short run: 32 of the build's 1,024 trials keeps the reference sums quick
TRIALS = 32


@cocotb.test()
async def test_sets_exact_large(dut):
    """Two beams of the large build: exact sets in order, at one sample a clock."""
    bench = SumBench(dut, seed=41, trials=TRIALS, beams=2)
    await bench.start()
    beams = [0, 1]
    last = bench.block + bench.trials + 24
    spacing = 2 * bench.trials + 8
    await bench.admit_blocks(beams, 0, last + 1, spacing=spacing)
    await bench.run_until_quiet(quiet=2000)
    sets = bench.check_set_order()
    want = expected_sets(bench, beams, last)
    bench.check(set_keys(sets) == want, f"sets {set_keys(sets)} differ from {want}")
    first = [block for block in bench.blocks if block.beam == 0]
    span = first[-1].cycle - first[0].cycle + bench.block if first else 1
    rate = len(first) * bench.block / span
    dut._log.info(f"plan window {bench.plan.window} beats, sets {len(sets)}, beam 0 set at {rate:.4f} samples "
                  f"a clock (target {SAMPLE_RATE_TARGET}), read beats {bench.read_beats}")
    bench.check(rate >= SAMPLE_RATE_TARGET, f"sample rate {rate:.4f}")
    bench.finish()
