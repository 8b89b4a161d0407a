"""Reset alone, reset in the middle of traffic, and an access on every port in the first cycle after reset."""

import cocotb
from cocotb.triggers import Timer

from mfb_bench import Bench
from mfb_driver import REGISTERS, RESP_OKAY, build_reset_values
from mfb_stimulus import Pulse, Traffic, blocks_to_beats


def pulses_for(traffic):
    def pulses(period, beam):
        if period == 0:
            return []
        return [Pulse(beam, (3 * period + beam) % traffic.trials, traffic.period_index(period),
                      70.5 + 13 * period, period % traffic.build.levels, 1, 0, 26.0)]
    return pulses


async def check_reset_values(bench):
    expected = build_reset_values(bench.build)
    for name, (_, _, reset) in REGISTERS.items():
        value = await bench.driver.read_value(name)
        want = expected[name] if reset is None else reset
        assert value == want, f"{name} reads {value:#x} after reset, expected {want:#x}"


@cocotb.test()
async def test_reset_alone(dut):
    """A reset with no traffic returns every register, and the ports stay quiet through it."""
    bench = Bench(dut, seed=301)
    await bench.start()
    await bench.driver.write("EPOCH", 9, expect=RESP_OKAY)
    await bench.driver.write("LINK1", 40, expect=RESP_OKAY)
    await bench.env.reset(cycles=5)
    await bench.program()
    await bench.env.reset(cycles=1)
    await bench.program()
    await bench.driver.write("CTX_BASE_LO", 0, expect=RESP_OKAY)
    await bench.env.reset(cycles=3)
    bench.driver.model = None
    await check_reset_values(bench)
    bench.assert_clean()


async def reset_when(bench, condition, what, limit=200000):
    await bench.env.wait_until(condition, limit, what)
    await bench.env.reset(cycles=bench.env.rng.randint(1, 12))


RESET_TRIALS = 6


async def traffic_then_reset(dut, seed, condition, what):
    """Traffic, a reset at the chosen moment, then fresh traffic under a new epoch compared with a fresh model."""
    bench = Bench(dut, seed=seed)
    await bench.start(trials=RESET_TRIALS)
    traffic = Traffic(bench.build, seed, trials=RESET_TRIALS)
    await bench.enable()
    bench.send(traffic.periods(3, pulses_for(traffic)))
    await reset_when(bench, lambda: condition(bench), what)
    bench.env.trig_sink.ready_probability = bench.env.trigger_ready

    # Records written before the reset carry the old epoch, so a fresh model sees them as absent like the block
    await bench.program(epoch=seed & 0xFFFF, trials=RESET_TRIALS)
    await bench.enable()
    after = Traffic(bench.build, seed + 1, trials=RESET_TRIALS, start_index=traffic.period_index(8))
    await bench.run(after.periods(3, pulses_for(after)))
    await bench.finish()


@cocotb.test()
async def test_reset_during_context_write(dut):
    """Reset in the middle of a context writeback burst."""
    await traffic_then_reset(dut, 311, lambda bench: bench.env.ctx_mem.w_current is not None
                             and bench.env.ctx_mem.w_current[2] > 10, "a context write burst")


@cocotb.test()
async def test_reset_during_context_read(dut):
    """Reset while context read data is streaming."""
    await traffic_then_reset(dut, 312, lambda bench: bench.env.ctx_mem.r_current is not None
                             and bench.env.ctx_mem.r_current[2] > 20, "a context read burst")


@cocotb.test()
async def test_reset_during_ring_write(dut):
    """Reset while a list is being written to the ring."""
    await traffic_then_reset(dut, 313, lambda bench: int(bench.dut.m_axi_ring_wvalid.value) == 1,
                             "a ring write")


@cocotb.test()
async def test_reset_during_trigger(dut):
    """Reset while a trigger is waiting on a stalled stream."""
    def stalled(bench):
        bench.env.trig_sink.ready_probability = 0.0
        return int(bench.dut.m_axis_trig_tvalid.value) == 1
    await traffic_then_reset(dut, 314, stalled, "a trigger")


@cocotb.test()
async def test_reset_with_context_read_and_ring_write(dut):
    """Reset with a context read and a ring write both outstanding, a register access waiting on its first cycle."""
    seed = 315
    bench = Bench(dut, seed=seed, axil_pause=0.0)
    env = bench.env
    await bench.start(trials=RESET_TRIALS)
    traffic = Traffic(bench.build, seed, trials=RESET_TRIALS)
    await bench.enable()
    bench.send(traffic.periods(3, pulses_for(traffic)))

    # We hold the ring's write responses once a record burst is out, so that the reset still finds it open
    ring = env.ring_monitor
    await env.wait_until(lambda: len(ring.bursts) > ring.responses, 200000, "a ring write")
    env.pauses.set_probability(env.ring_mem.b_channel, 1.0)
    reading = env.ctx_mem
    await env.wait_until(lambda: reading.r_current is not None and reading.r_current[2] < reading.r_current[1] - 4,
                         20000, "a context read beside the ring write")
    assert len(ring.bursts) > ring.responses, "the ring write was answered while its responses were held"

    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    env.source.clear()
    await env.wait_cycles(4)
    env.pauses.set_probability(env.ring_mem.b_channel, 1.0 - env.memory_ready)
    epoch = seed & 0xFFFF
    write = cocotb.start_soon(env.axil.write(REGISTERS["EPOCH"][0], epoch.to_bytes(4, "little")))
    read = cocotb.start_soon(env.axil.read(REGISTERS["STATUS"][0], 4))
    await env.release_reset()
    env.beats_sent = len(env.stream_monitor.accepted)

    response = await write
    assert int(response.resp) == RESP_OKAY, "the EPOCH write in the first cycle after reset was refused"
    response = await read
    status = int.from_bytes(response.data, "little")
    assert int(response.resp) == RESP_OKAY and status == REGISTERS["STATUS"][2], \
        f"STATUS reads {status:#x} in the first cycle after reset, expected {REGISTERS['STATUS'][2]:#x}"

    # Records written before the reset carry another epoch, so a fresh model sees them as absent like the block
    await bench.program(epoch=epoch, trials=RESET_TRIALS)
    await bench.enable()
    after = Traffic(bench.build, seed + 1, trials=RESET_TRIALS, start_index=traffic.period_index(8))
    await bench.run(after.periods(3, pulses_for(after)))
    await bench.finish()


@cocotb.test()
async def test_access_first_cycle_after_reset(dut):
    """Every port is offered a transfer from the first cycle after a reset cut into traffic."""
    bench = Bench(dut, seed=321, stream_pause=0.0, memory_ready=1.0, trigger_ready=1.0, axil_pause=0.0)
    await bench.start(trials=RESET_TRIALS)
    env = bench.env
    traffic = Traffic(bench.build, 321, trials=RESET_TRIALS)
    await bench.enable()
    bench.send(traffic.periods(1))
    await env.wait_until(lambda: int(dut.m_axi_ctx_rvalid.value) == 1, 100000, "context read data")

    # Queue work on every input port in reset, so that each is offered at the first edge after it
    await env.wait_cycles(1)
    dut.rst_n.value = 0
    env.source.clear()
    await env.wait_cycles(3)
    epoch = 0x77
    write = cocotb.start_soon(env.axil.write(REGISTERS["EPOCH"][0], epoch.to_bytes(4, "little")))
    read = cocotb.start_soon(env.axil.read(REGISTERS["ID"][0], 4))
    after = Traffic(bench.build, 322, trials=RESET_TRIALS, start_index=traffic.period_index(4))
    blocks = after.periods(3, pulses_for(after))
    beats = blocks_to_beats(blocks, bench.rng)
    env.beats_sent = len(env.stream_monitor.accepted)
    env.send_beats(beats)
    await env.release_reset()

    response = await write
    assert int(response.resp) == RESP_OKAY, "the first register write after reset was refused"
    response = await read
    ident = int.from_bytes(response.data, "little")
    assert ident == build_reset_values(bench.build)["ID"], f"the first read after reset returned {ident:#x}"
    assert not env.stream_monitor.accepted or env.stream_monitor.accepted[-1] <= env.reset_rise_cycle, \
        "an input beat was taken while the block was disabled"

    # The header has waited since the first cycle, and goes in once the block is programmed and enabled
    await bench.program(epoch=epoch, trials=RESET_TRIALS)
    for tdata, tuser, tlast in beats:
        bench.model.push_beat(tdata, tuser, bool(tlast))
    await bench.enable()
    await bench.drain_while_streaming()
    await bench.finish()
