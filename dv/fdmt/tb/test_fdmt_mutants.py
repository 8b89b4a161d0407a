"""Short runs of the small build with a tight cycle limit, so that a fault that stalls the front end ends the test."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra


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
