"""Restarts to a lower index: a packet dropped after the restart, and a restart while reads are in flight."""

import cocotb

from vrb_model import EXPIRED, MISSING, UNWRITTEN, VALID

from vrb_bench import VrbBench, landed_ring


def states_of(bench, dump=0):
    return {(channel, frame): state for _, channel, frame, state, _ in bench.dumps_seen()[dump]["packets"]}


@cocotb.test()
async def test_restart_with_dropped_packet(dut):
    """After a restart from frame 7 back to frame 2, channel 5 of the new frame 4 is dropped short. Its slot still
    holds the old frame 4 with the same index and epoch, which must read missing by its restart count."""
    bench = VrbBench(dut, seed=31)
    await bench.start()
    await bench.configure(f=3)
    await landed_ring(bench, [0], range(8))
    bench.send_frames(0, [2, 3], restart_first=True)
    bench.send_frames(0, [4], skip={(4, 5)})
    bench.send_beats(bench.packet_beats(0, 5, 4, data_beats=1))
    await landed_ring(bench, [0], range(5, 10))
    bench.send_trigger(*bench.trigger_for_frame(4))
    await bench.finish()
    bench.assert_clean()
    states = states_of(bench)
    assert states[(5, 4)] == MISSING, states
    assert all(state == VALID for key, state in states.items() if key != (5, 4)), states


@cocotb.test()
async def test_restart_with_reads_in_flight(dut):
    """A restart to a lower index lands while the first reads of a dump are in flight. Those packets are never
    valid, and the rest wait for frames above the new start that never come."""
    bench = VrbBench(dut, seed=32, read_latency=400)
    build = await bench.start()
    await bench.configure(f=3, post=build.samples + build.samples // 2 - 1, wait_limit=2000)
    await landed_ring(bench, [0], range(6))
    bench.send_trigger(*bench.trigger_for_frame(2))
    env = bench.env
    await env.wait_until(lambda: len(env.trace.ar) >= 1, 5000, "the dump's first read")
    bench.send_beats(bench.packet_beats(0, 0, 1, restart=True))
    await bench.finish()
    # A read decided before the restart and issued after it may give missing or expired, so the model allows both
    bench.assert_clean(exact=False)
    states = states_of(bench)
    assert VALID not in states.values(), states
    assert EXPIRED in states.values(), "no read was in flight across the restart"
    assert UNWRITTEN in states.values(), states
    for cycle, beam, channel, frame, possible, seen in bench.model.ambiguous:
        assert VALID not in possible, f"channel {channel} frame {frame} could have been valid"


@cocotb.test()
async def test_new_epoch_after_reenable(dut):
    """Disable, a new epoch and enable again. A slot left from the old epoch with the same index reads missing."""
    bench = VrbBench(dut, seed=33)
    await bench.start()
    await bench.configure(f=3)
    await landed_ring(bench, [0], range(5))
    await bench.write("CTRL", 0)
    await bench.wait_status(0x3)
    bench.epoch += 1
    await bench.write("EPOCH", bench.epoch)
    await bench.write("CTRL", 1)
    bench.send_frames(0, [1], skip={(1, 2)})
    await landed_ring(bench, [0], range(2, 4))
    bench.send_trigger(*bench.trigger_for_frame(1))
    await bench.finish()
    bench.assert_clean()
    states = states_of(bench)
    assert states[(2, 1)] == MISSING, states
    assert all(state == VALID for key, state in states.items() if key != (2, 1)), states
