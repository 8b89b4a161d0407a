"""The bank's input stalled until the ring is overtaken, and long write responses, on the small build."""

import cocotb

from fdmt_env import CUT_OVERTAKE, FdmtBench
from fdmt_stimulus import Spectra


@cocotb.test()
async def test_ring_overtaken(dut):
    """The bank holds ready low for three block periods of input, so stage 2 falls behind the ring. Dropped sets are
    counted, and every block that is sent equals the model."""
    bench = FdmtBench(dut, seed=31)
    build = await bench.start()
    await bench.configure(top=2 * build.channels, beams=1)
    count = 7 * build.block
    spectra = Spectra(build, 31, count + 8)
    bench.memory.check_reads = False
    bench.sink.hold = True
    bench.send_indices(0, 4 * build.block, spectra)
    await bench.wait_until(bench.source.idle, 10_000_000, "the stalled part of the input going in")
    bench.sink.hold = False
    bench.send_indices(4 * build.block, count - 4 * build.block, spectra)
    await bench.drain()
    bench.compare(cuts=(CUT_OVERTAKE,), unsent=(CUT_OVERTAKE,))
    await bench.check_counters()
    dropped = bench.model.counters["CNT_DROP_OVERTAKE"]
    bench.figure(f"block sets sent {len(bench.observed_sets())}, whole {bench.model.counters['CNT_SETS']}, "
                 f"dropped or cut by overtaking {dropped}")
    if dropped == 0:
        bench.miss("the stall did not overtake the ring")
    bench.report("ring overtaken")


@cocotb.test()
async def test_long_write_latency(dut):
    """Write responses 3,000 clocks late, so stage 2 waits on the written-through index. The memory model flags any
    read of a beat whose write has not had its response. The specification's input burst assumes responses within
    128 clocks, so the index sets go in at four times the absorbed interval."""
    bench = FdmtBench(dut, seed=32, write_latency=3000, read_latency=40)
    build = await bench.start()
    await bench.configure(top=100 * build.channels, beams=2)
    count = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 32, count)
    bench.send_indices(0, count, spectra, interval=4 * bench.interval())
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    latencies = bench.latency_figures()
    bench.figure(f"block sets sent {len(bench.observed_sets())}, first header {min(latencies, default=None)} to "
                 f"{max(latencies, default=None)} clocks after the closing spectrum with 3,000-clock write responses")
    if not latencies or min(latencies) < 3000:
        bench.miss("no set waited for its write responses")
    bench.report("long write latency")
