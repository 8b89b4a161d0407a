"""Reset in mid-traffic, and an access on every port at the first clock after reset."""

import cocotb
from cocotb.triggers import ClockCycles, Event, First, RisingEdge

from vrb_model import VALID

from vrb_bench import VrbBench, landed_ring


def last_cycle(records, after):
    return max((record[0] for record in records), default=after)


async def bursts_open(env, limit):
    """Wait for an edge after which the ports show a write burst (AW taken, its B not yet) and a read burst (AR
    taken, its last R beat not yet) both open."""
    trace = env.trace
    seen = Event()
    watching = True

    def step(cycle, in_reset):
        if not watching or in_reset:
            return
        start = trace.resets[-1]
        write_open = last_cycle(trace.aw, start) > start and \
            last_cycle(trace.aw, start) >= last_cycle(trace.b, start)
        read_open = last_cycle(trace.ar, start) > start and \
            last_cycle(trace.ar, start) >= last_cycle([beat for beat in trace.r if beat[3]], start)
        if write_open and read_open:
            seen.set()

    # The check runs on the ticker after the memory has recorded this edge's handshakes, so that a B or a last R
    # beat at the same edge is never missed. A coroutine of its own could wake before the memory at that edge.
    env.ticker.add(step)
    try:
        await First(seen.wait(), ClockCycles(env.top.clk, limit))
    finally:
        watching = False
    env.check_failed()
    assert seen.is_set(), f"clock {env.cycle}: no write and read burst open together within {limit} clocks"


@cocotb.test()
async def test_reset_in_mid_traffic(dut):
    """Reset lands with packets streaming, a dump half sent, and a write burst and a read burst both open at the
    memory ports. The block comes back disabled with every register at its reset value, and a fresh configuration
    dumps cleanly."""
    bench = VrbBench(dut, seed=61, dump_ready=0.5)
    build = await bench.start()
    await bench.configure(f=3)
    await landed_ring(bench, [0, 1], range(5))
    bench.send_trigger(*bench.trigger_for_frame(2))
    bench.send_trigger(*bench.trigger_for_frame(2, beam=1))
    bench.send_frames(0, range(5, 9))
    env = bench.env
    await env.wait_until(lambda: len(env.trace.dump) > 3 * build.data_beats, 20000, "a dump under way")
    await bursts_open(env, 20000)
    await env.reset()
    await env.cycles(4)
    assert await bench.read("CTRL") == 0
    status = await bench.read("STATUS")
    assert status == 0x3, f"STATUS {status:#x} after reset"
    for name in ("CNT_PKT", "CNT_TRIG", "IRQ_STATUS"):
        assert await bench.read(name) == 0, f"{name} survived reset"

    bench.triggers_sent = env.sink.trailers
    await bench.configure(f=3)
    await landed_ring(bench, [1], range(4))
    bench.send_trigger(*bench.trigger_for_frame(1, beam=1))
    await bench.finish()
    bench.assert_clean()
    last = bench.dumps_seen()[-1]
    assert last["header"][1] & 0xFFFFFFFF == 0, "the dump sequence number did not restart at 0"
    assert {packet[3] for packet in last["packets"]} == {VALID}


@cocotb.test()
async def test_access_at_first_clock_after_reset(dut):
    """A packet, a trigger, a register write, a ready dump sink and a ready memory are all offered through reset.
    Nothing is accepted in reset or at the first two edges after it, and each is taken afterwards."""
    bench = VrbBench(dut, seed=62)
    await bench.start()
    env = bench.env
    for part in (env.volt, env.trig, env.sink, env.memory):
        part.drive_in_reset = True
    bench.send_beats(bench.packet_beats(0, 0, 0))
    env.trig.queue.extend([(1, 0), (2, 1)])
    await env.reset(keep_queues=True)
    release = env.cycle
    write = cocotb.start_soon(bench.write("PRE", 0x55))
    await RisingEdge(dut.clk)
    await write
    await env.wait_until(lambda: env.volt.idle() and env.trig.idle(), 200, "the offered beats to be taken")
    first_volt = env.trace.volt[0][0] if env.trace.volt else None
    assert first_volt is not None and first_volt - release > 2, f"first beat at {first_volt}, release at {release}"
    assert await bench.read("PRE") == 0x55
    counters = await bench.finish(drain=False)
    bench.assert_clean()
    assert counters["CNT_PKT_IDLE"] == 1 and counters["CNT_TRIG_DROP"] == 1, counters


@cocotb.test()
async def test_resets_after_each_packet_count(dut):
    """Reset in the middle of the packet after one, two and three whole packets, so that the intake and the writer
    are caught at different places, then a fresh configuration that must write and dump cleanly each time."""
    bench = VrbBench(dut, seed=63)
    build = await bench.start()
    env = bench.env
    for count in range(1, 4):
        bench.triggers_sent = env.sink.trailers
        await bench.configure(f=3)
        beats = []
        for channel in range(count):
            beats += bench.packet_beats(0, channel, 0)
        beats += bench.packet_beats(0, count, 0)[:2]
        bench.send_beats(beats)
        await env.wait_until(lambda: env.volt.idle(), 2000, "the packets before the reset")
        await env.cycles(count)
        await env.reset()
        await env.cycles(4)
        bench.triggers_sent = env.sink.trailers
        await bench.configure(f=3)
        await landed_ring(bench, [0], range(4))
        bench.send_trigger(*bench.trigger_for_frame(1))
        await bench.wait_dumps(bench.triggers_sent)
        await env.reset()
        await env.cycles(4)
    await bench.finish(drain=False)
    bench.assert_clean()
    valid = [packet for dump in bench.dumps_seen() for packet in dump["packets"] if packet[3] == VALID]
    assert len(valid) == 3 * build.channels, f"{len(valid)} valid packets in three dumps"
