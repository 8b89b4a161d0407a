"""Random pulses over all series on fixed seeds, with heavier backpressure and a changing beam order."""

import cocotb

from mfb_bench import Bench
from mfb_stimulus import Traffic


async def run_random_pulses(dut, seed):
    bench = Bench(dut, seed=seed, stream_pause=0.4, memory_ready=0.6, trigger_ready=0.5, axil_pause=0.4)
    await bench.start()
    traffic = Traffic(bench.build, seed)
    await bench.enable()
    blocks = []
    for period in range(3):
        order = [1, 0] if (period + seed) % 2 else [0, 1]
        for beam in order:
            pulses = traffic.random_pulses(period, beam, 3) if period else []
            blocks += traffic.block_set(period, beam, pulses)
    await bench.run(blocks)
    await bench.finish()


@cocotb.test()
async def test_random_pulses_seed21(dut):
    """Random pulses, heavier backpressure and a changing beam order."""
    await run_random_pulses(dut, 21)


@cocotb.test()
async def test_random_pulses_seed22(dut):
    """The same on another seed."""
    await run_random_pulses(dut, 22)
