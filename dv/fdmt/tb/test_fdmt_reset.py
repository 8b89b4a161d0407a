"""Reset of the front end in the middle of traffic, with an access in the first clock after it."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra

STATUS_IDLE = 0x1


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset while spectra go in, a block set goes out and writes and reads are outstanding. The ports stay quiet
    through reset and two clocks after it, ID reads right in the first access, every register is back at its reset
    value, and a second run from index 0 equals the model."""
    bench = FdmtBench(dut, seed=101)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7, beams=2)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 101, count)
    bench.send_indices(0, count, spectra)
    await bench.wait_until(lambda: bench.sink.beats > 2 * build.out_beats and bench.memory.outstanding() > 0,
                           2_000_000, "output and memory traffic under way")
    in_flight = bench.memory.outstanding()
    sent = bench.sink.beats

    # reset with input, output and memory all busy
    dut.rst_n.value = 0
    bench.source.queue.clear()
    await bench.cycles(5)
    bench.model.reset()
    bench.sink.blocks.clear()
    dut.rst_n.value = 1
    ident = await bench.read("ID")
    if ident >> 16 != 0x4644:
        bench.error(f"ID reads {ident:#x} in the first access after reset")
    status = await bench.read("STATUS")
    if status != STATUS_IDLE:
        bench.error(f"STATUS reads {status:#x} after reset, expected {STATUS_IDLE:#x}")
    for name in ("CNT_SPECTRA", "CNT_SETS", "CNT_RESTART", "IRQ_STATUS", "CTRL", "PLAN_WINDOW"):
        value = await bench.read(name)
        if value:
            bench.error(f"{name} reads {value:#x} after reset")
    await bench.cycles(200)
    if bench.memory.outstanding():
        bench.error("the block left memory transactions open after reset")

    # a fresh run
    await bench.configure(top=3 * build.channels + 7, beams=2)
    count = build.block + build.trials + 8
    spectra = Spectra(build, 102, count)
    bench.send_indices(0, count, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    bench.figure(f"reset with {in_flight} memory transactions outstanding and {sent} output beats sent, "
                 f"block sets after it {len(bench.observed_sets())}")
    if not bench.observed_sets():
        bench.miss("no block set after the reset")
    bench.report("reset under traffic")
