"""Input rate with 100 cycles of write-response latency, on the small build."""

import cocotb

from vrb_bench import VrbBench, landed_ring
from vrb_rates import FifoRoom, input_rate


@cocotb.test()
async def test_input_rate(dut):
    """Both beams at one beat a clock for 24 frames: nothing is dropped and tready never falls."""
    bench = VrbBench(dut, seed=71, write_latency=100)
    build = await bench.start()
    await bench.configure(f=4)
    first = len(bench.env.trace.volt)
    room = FifoRoom(bench)
    for frame in range(24):
        for beam in range(build.beams):
            bench.send_frames(beam, [frame])
    await landed_ring(bench, [], [])
    counters = await bench.finish()
    bench.assert_clean()
    input_rate(bench, first, counters)
    room.report(bench)
