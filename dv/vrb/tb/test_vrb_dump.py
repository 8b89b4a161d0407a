"""Dumps of landed frames on the small build: windows, levels, wide pulses and backpressure."""

import cocotb

from vrb_model import VALID, channel_window

from vrb_bench import VrbBench, dispersed_delays, landed_ring


@cocotb.test()
async def test_single_dump(dut):
    """One trigger over landed frames, so every channel of its frame is dumped valid."""
    bench = VrbBench(dut, seed=1)
    build = await bench.start()
    await bench.configure(f=4)
    await landed_ring(bench, [0], range(6))
    bench.send_trigger(*bench.trigger_for_frame(2))
    await bench.finish()
    bench.assert_clean()
    counts = bench.state_counts()
    assert counts["valid"] == build.channels, f"states {counts}, every channel valid expected"


@cocotb.test()
async def test_dispersed_levels(dut):
    """Dispersed windows of pulses at every level on both beams, the longer ones cut."""
    bench = VrbBench(dut, seed=2, dump_ready=0.8)
    build = await bench.start()
    await bench.configure(f=6, ratio=0x180, offset=40, pre=6, post=10, delays=dispersed_delays(build))
    await landed_ring(bench, [0, 1], range(50))
    for level in range(8):
        bench.send_trigger(*bench.trigger_words(200 + 24 * level, level=level, trial=5 + level, beam=level % 2,
                                                fraction=level))
    await bench.finish()
    bench.assert_clean()
    counts = bench.state_counts()
    assert counts["valid"] == sum(len(dump["packets"]) for dump in bench.dumps_seen()), counts
    assert bench.model.counters["CNT_CUT"] > 0, "no window was long enough to be cut"


@cocotb.test()
async def test_wide_pulse_deepest_level(dut):
    """A wide pulse at the deepest level: every frame of the pulse's span, before and after its centre, is dumped."""
    bench = VrbBench(dut, seed=3)
    build = await bench.start()
    ratio, pre, post, level, trial = 0x400, 8, 8, 3, 4
    delays = dispersed_delays(build, step=0.5)
    await bench.configure(f=6, ratio=ratio, pre=pre, post=post, delays=delays)
    await landed_ring(bench, [1], range(40))
    word0, word1 = bench.trigger_words(100, level=level, trial=trial, beam=1)
    bench.send_trigger(word0, word1)
    await bench.finish()
    bench.assert_clean()

    # The span is worked out here from the pulse alone, apart from the model's window arithmetic
    t = 100 * ratio >> 8
    width = (ratio << level) >> 8
    dumped = {}
    for beam, channel, frame, state, data in bench.dumps_seen()[0]["packets"]:
        dumped.setdefault(channel, set()).add(frame)
        assert state == VALID, f"channel {channel} frame {frame} is state {state}"
    for channel in range(build.channels):
        centre = t + ((trial * delays[channel]) >> 8)
        span = set(range((centre - width // 2) // build.samples, (centre + width // 2) // build.samples + 1))
        missing = span - dumped.get(channel, set())
        assert not missing, f"channel {channel} lacks frames {sorted(missing)} of the pulse around sample {centre}"
        first, count, cut = channel_window(build, t, trial, delays[channel], ratio, level, pre, post)
        assert dumped[channel] == set(range(first, first + count))


@cocotb.test()
async def test_dump_backpressure(dut):
    """Random backpressure on the dump stream and gaps on both input streams, over a queue of triggers."""
    bench = VrbBench(dut, seed=4, dump_ready=0.35, volt_gap=0.3, trig_gap=0.5)
    build = await bench.start()
    await bench.configure(f=5, ratio=0x100, pre=20, post=20, delays=dispersed_delays(build, step=0.25))
    await landed_ring(bench, [0, 1], range(24))
    for number in range(10):
        bench.send_trigger(*bench.trigger_words(64 + 23 * number, level=number % 4, trial=number, beam=number % 2))
    await bench.finish()
    bench.assert_clean()
    assert len(bench.dumps_seen()) == 10


@cocotb.test()
async def test_window_clamped_at_zero(dut):
    """PRE reaches below sample 0, so the window starts at frame 0."""
    bench = VrbBench(dut, seed=5)
    await bench.start()
    await bench.configure(f=4, pre=30)
    await landed_ring(bench, [0], range(5))
    bench.send_trigger(*bench.trigger_words(20))
    await bench.finish()
    bench.assert_clean()
    frames = {frame for _, _, frame, _, _ in bench.dumps_seen()[0]["packets"]}
    assert frames == {0, 1}, f"frames {frames}"
