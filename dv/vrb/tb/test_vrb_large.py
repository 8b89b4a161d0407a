"""Short tests on the large build: full-rate input and a whole dump at the dump-rate budget."""

import cocotb

from vrb_model import VALID

from vrb_bench import VrbBench, landed_ring
from vrb_rates import FifoRoom, dump_rate, input_rate

DUMP_RATE_BUDGET = 0.90


@cocotb.test()
async def test_large_rates(dut):
    """Frame 0 of every channel at one beat a clock with 100 cycles of write-response latency, then one packet of
    frame 2 so that frame 0 lands. The dump of frame 0 then reads 1,024 packets with 100 cycles of read latency."""
    bench = VrbBench(dut, seed=81, write_latency=100, read_latency=100, max_cycles=120000)
    await bench.start()
    await bench.configure(f=2, wait_limit=1000)
    first = len(bench.env.trace.volt)
    room = FifoRoom(bench)
    bench.send_frames(0, [0])
    bench.send_beats(bench.packet_beats(0, 0, 2))
    await landed_ring(bench, [], [])
    read_start = bench.env.cycle
    bench.send_trigger(*bench.trigger_for_frame(0))
    counters = await bench.finish()
    bench.assert_clean()
    input_rate(bench, first, counters)
    room.report(bench)
    states = {packet[3] for packet in bench.dumps_seen()[0]["packets"]}
    assert states == {VALID}, f"states {states}"
    rate = dump_rate(bench, read_start)
    assert rate >= DUMP_RATE_BUDGET, f"dump rate {rate:.3f} R beats a clock is below the budget of {DUMP_RATE_BUDGET}"


@cocotb.test()
async def test_large_reset_values(dut):
    """The large build's identity and sizes, and its reset values, from a random start state."""
    bench = VrbBench(dut, seed=82)
    await bench.start()
    assert await bench.read("STATUS") == 0x3
    await bench.finish(drain=False)
    bench.assert_clean()
