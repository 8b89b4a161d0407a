"""Short runs of the small build with a tight cycle limit, so that a fault that stalls the front end ends the test."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra
from test_fdmt_errors import send_overflowed


@cocotb.test()
async def test_two_sets_in_time(dut):
    """Two beams, two block sets each. A healthy front end sends them well within the limit, so a stalled stage or
    a second stage that reads while no set runs shows up as a watchdog failure or a wrong set."""
    bench = FdmtBench(dut, seed=53, max_cycles=400_000)
    build = await bench.start()
    await bench.configure(top=3 * build.channels, beams=2)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 53, count)
    bench.send_indices(0, count, spectra)
    await bench.drain(limit=300_000)
    bench.compare()
    await bench.check_counters()
    sent = sorted((item["beam"], item["index"] // build.block) for item in bench.observed_sets())
    bench.figure(f"block sets sent {sent} by clock {bench.cycle}")
    if len(sent) != 2 * build.beams:
        bench.error(f"{len(sent)} block sets sent, expected {2 * build.beams}")
    bench.report("two sets in time")


@cocotb.test()
async def test_overflow_then_same_index(dut):
    """Index 101 of both beams is dropped by an overflow and then sent again, so the indices stay consecutive and
    only the lost spectrum makes each beam restart at 101. Block 0 is dropped and block 1 carries the first-block
    flag, as the model gives."""
    bench = FdmtBench(dut, seed=57, max_cycles=400_000)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7, beams=2)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 57, count)
    burst = 100
    bench.send_indices(0, burst, spectra)
    for beam in range(bench.beams):
        bench.send(beam, burst, spectra(beam, burst))
    for beam in range(bench.beams):
        send_overflowed(bench, beam, burst + 1, spectra(beam, burst + 1))
    bench.idle_clocks(3 * bench.interval())
    bench.send_indices(burst + 1, count - burst - 1, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    counters = bench.model.counters
    bench.figure(f"CNT_OVERFLOW {counters['CNT_OVERFLOW']}, CNT_RESTART {counters['CNT_RESTART']}, "
                 f"CNT_GAP {counters['CNT_GAP']}, block sets sent {len(bench.observed_sets())}")
    if counters["CNT_OVERFLOW"] == 0 or counters["CNT_GAP"] != 0:
        bench.miss("the overflow case did not drop a spectrum without a gap")
    bench.report("overflow then the same index")
