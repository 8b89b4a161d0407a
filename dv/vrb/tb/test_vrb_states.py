"""Each of the five packet states on the small build, from the cases that cause them."""

import cocotb

from vrb_model import EXPIRED, MISSING, READ_ERROR, UNWRITTEN, VALID

from vrb_bench import DATA_BASE, TAG_BASE, VrbBench, landed_ring


def slot(bench, beam, channel, frame):
    build = bench.build
    return (beam * (1 << bench.f) + frame % (1 << bench.f)) * build.channels + channel


def states_of(bench, dump=0):
    return {(channel, frame): state for _, channel, frame, state, _ in bench.dumps_seen()[dump]["packets"]}


@cocotb.test()
async def test_trigger_too_late_for_the_ring(dut):
    """The ring holds four frames and the stream has moved twenty on, so the whole window is expired."""
    bench = VrbBench(dut, seed=11)
    await bench.start()
    await bench.configure(f=2)
    await landed_ring(bench, [0], range(20))
    bench.send_trigger(*bench.trigger_for_frame(5))
    await bench.finish()
    bench.assert_clean()
    assert set(states_of(bench).values()) == {EXPIRED}
    assert not bench.env.trace.ar, "an expired frame was read"


@cocotb.test()
async def test_overwrite_while_dump_stalled(dut):
    """The dump stream stalls early in a dump while the writer overwrites the ring, so later frames expire."""
    bench = VrbBench(dut, seed=12, dump_ready=0.0)
    build = await bench.start()
    await bench.configure(f=2, post=23)
    await landed_ring(bench, [0], range(6))
    bench.send_trigger(*bench.trigger_for_frame(2))
    await bench.env.wait_until(lambda: len(bench.env.trace.ar) >= 2, 5000, "the first read")
    await bench.env.cycles(400)
    await landed_ring(bench, [0], range(6, 12))
    bench.env.sink.ready = 1.0
    await bench.finish()
    bench.assert_clean()
    states = list(states_of(bench).values())
    assert states.count(EXPIRED) >= len(states) - build.read_ahead, f"states {states}"
    assert VALID in states, "no packet was read before the overwrite"


@cocotb.test()
async def test_dropped_packet_reads_missing(dut):
    """A short packet is dropped whole, so its slot keeps the tag of the frame four below and reads missing."""
    bench = VrbBench(dut, seed=13)
    build = await bench.start()
    await bench.configure(f=2)
    await landed_ring(bench, [0], range(7))
    bench.send_frames(0, [7], skip={(7, 5)})
    bench.send_beats(bench.packet_beats(0, 5, 7, data_beats=build.data_beats - 1))
    await landed_ring(bench, [0], range(8, 10))
    bench.send_trigger(*bench.trigger_for_frame(7))
    await bench.finish()
    bench.assert_clean()
    states = states_of(bench)
    assert states[(5, 7)] == MISSING, states
    assert all(state == VALID for key, state in states.items() if key != (5, 7))
    assert bench.model.counters["CNT_FRAMING"] == 1


@cocotb.test()
async def test_data_write_error_reads_missing(dut):
    """A data burst answered with SLVERR leaves the tag unwritten, so the packet reads missing."""
    bench = VrbBench(dut, seed=14)
    build = await bench.start()
    await bench.configure(f=3)
    bad = DATA_BASE + slot(bench, 0, 9, 2) * build.packet_bytes
    bench.env.memory.write_error = lambda ordinal, address, beats: 2 if address == bad else 0
    await landed_ring(bench, [0], range(5))
    bench.send_trigger(*bench.trigger_for_frame(2))
    await bench.finish()
    bench.assert_clean()
    states = states_of(bench)
    assert states[(9, 2)] == MISSING, states
    assert bench.model.counters["CNT_WR_ERR"] == 1


@cocotb.test()
async def test_tag_write_error(dut):
    """A tag burst answered with DECERR is counted, and the old tag makes the packet read missing."""
    bench = VrbBench(dut, seed=15)
    build = await bench.start()
    await bench.configure(f=3)
    bad = TAG_BASE + slot(bench, 0, 0, 2) * 16
    bench.env.memory.write_error = lambda ordinal, address, beats: 3 if address == bad else 0
    await landed_ring(bench, [0], range(5))
    bench.send_trigger(*bench.trigger_for_frame(2))
    await bench.finish()
    bench.assert_clean()
    assert states_of(bench)[(0, 2)] == MISSING
    assert bench.model.counters["CNT_WR_ERR"] == 1 and bench.model.counters["CNT_PKT"] == 5 * build.channels - 1


@cocotb.test()
async def test_frame_not_yet_written(dut):
    """A trigger far ahead of the running stream waits WAIT_LIMIT clocks and then gives not written, and the
    next dump goes ahead."""
    bench = VrbBench(dut, seed=16)
    await bench.start()
    await bench.configure(f=3, wait_limit=3000)
    await landed_ring(bench, [0], range(4))
    bench.send_frames(0, range(4, 60))
    await bench.env.cycles(200)
    bench.send_trigger(*bench.trigger_for_frame(100000))
    bench.send_trigger(*bench.trigger_for_frame(1))
    await bench.wait_dumps(2, limit=20000)
    assert bench.env.volt.queue, "the stream ended before the wait did, so the test did not wait with it running"
    await bench.finish()
    bench.assert_clean()
    assert set(states_of(bench, 0).values()) == {UNWRITTEN}
    assert set(states_of(bench, 1).values()) == {EXPIRED}


@cocotb.test()
async def test_frame_lands_during_wait(dut):
    """A trigger for a frame a few above the newest waits, well inside the limit, until it lands."""
    bench = VrbBench(dut, seed=17)
    await bench.start()
    await bench.configure(f=4, wait_limit=60000)
    await landed_ring(bench, [0], range(4))
    bench.send_trigger(*bench.trigger_for_frame(6))
    await bench.env.cycles(1500)
    bench.send_frames(0, range(4, 10))
    await bench.finish()
    bench.assert_clean()
    assert set(states_of(bench).values()) == {VALID}


@cocotb.test()
async def test_wait_limit_runs_out_once(dut):
    """The limit counts from the dump's first wait, so once it has run out no later frame waits."""
    bench = VrbBench(dut, seed=18)
    build = await bench.start()
    await bench.configure(f=4, wait_limit=500, post=3 * build.samples)
    await landed_ring(bench, [0], range(4))
    bench.send_trigger(*bench.trigger_for_frame(1))
    await bench.finish()
    bench.assert_clean()
    states = states_of(bench)
    assert {state for (channel, frame), state in states.items() if frame <= 1} == {VALID}
    assert {state for (channel, frame), state in states.items() if frame >= 3} == {UNWRITTEN}
    # frame 2 is open, so it waits too
    assert {state for (channel, frame), state in states.items() if frame == 2} == {UNWRITTEN}


@cocotb.test()
async def test_beam_without_packets(dut):
    """A beam that has had no packet since enable has no landed frame, so its dump is all not written."""
    bench = VrbBench(dut, seed=19)
    await bench.start()
    await bench.configure(f=3, wait_limit=300)
    await landed_ring(bench, [0], range(4))
    bench.send_trigger(*bench.trigger_for_frame(1, beam=1))
    await bench.finish()
    bench.assert_clean()
    assert set(states_of(bench).values()) == {UNWRITTEN}


@cocotb.test()
async def test_read_errors(dut):
    """SLVERR on a data read and DECERR on a tag read give read error, each counted once."""
    bench = VrbBench(dut, seed=20)
    build = await bench.start()
    await bench.configure(f=3)
    bad_data = DATA_BASE + slot(bench, 0, 3, 2) * build.packet_bytes
    bad_tag = TAG_BASE + slot(bench, 0, 11, 2) * 16
    bench.env.memory.read_error = lambda ordinal, address, beats: {bad_data: 2, bad_tag: 3}.get(address, 0)
    await landed_ring(bench, [0], range(5))
    bench.send_trigger(*bench.trigger_for_frame(2))
    await bench.finish()
    bench.assert_clean()
    states = states_of(bench)
    assert states[(3, 2)] == READ_ERROR and states[(11, 2)] == READ_ERROR, states
    assert bench.model.counters["CNT_RD_ERR"] == 2
    assert sum(state == VALID for state in states.values()) == build.channels - 2


@cocotb.test()
async def test_reference_sample_wraps(dut):
    """A negative OFFSET wraps the reference sample to the top of the index range, where nothing has landed."""
    bench = VrbBench(dut, seed=21)
    build = await bench.start()
    await bench.configure(f=3, offset=-100, wait_limit=200)
    await landed_ring(bench, [0], range(4))
    bench.send_trigger(*bench.trigger_words(20))
    await bench.finish()
    bench.assert_clean()
    frames = {frame for _, frame in states_of(bench)}
    assert frames == {((1 << 64) - 80) // build.samples}, frames
    assert set(states_of(bench).values()) == {UNWRITTEN}


@cocotb.test()
async def test_disable_ends_waits(dut):
    """Disabling while a dump waits for a frame ends that wait and every later one at once as not written, lets the
    queued trigger's dump run, and drops a trigger sent after it."""
    bench = VrbBench(dut, seed=22)
    await bench.start()
    await bench.configure(f=3, wait_limit=100000)
    await landed_ring(bench, [0], range(4))
    bench.send_trigger(*bench.trigger_for_frame(50))
    bench.send_trigger(*bench.trigger_for_frame(60))
    await bench.env.cycles(600)
    status = await bench.read("STATUS")
    assert status & 0x14 == 0x14, f"STATUS {status:#x} shows no dump waiting for a frame"
    await bench.write("CTRL", 0)
    disabled = bench.env.cycle
    bench.send_trigger(*bench.trigger_for_frame(1), dumped=False)
    await bench.wait_dumps(2, limit=5000)
    assert bench.env.cycle - disabled < 5000
    await bench.finish()
    bench.assert_clean()
    for number in range(2):
        assert set(states_of(bench, number).values()) == {UNWRITTEN}
    assert bench.model.counters["CNT_TRIG_DROP"] == 1


async def high_frames(dut, seed, base):
    """Frames from base on, where the newest and the dumped frame differ in the high half of the frame number."""
    bench = VrbBench(dut, seed=seed)
    await bench.start()
    await bench.configure(f=3)
    await landed_ring(bench, [0], range(base, base + 6))
    for frame in (base + 2, base + 3):
        bench.send_trigger(*bench.trigger_for_frame(frame))
    await bench.wait_dumps(2)
    await landed_ring(bench, [0], range(base + 6, base + 13))
    for frame in (base + 4, base + 5, base + 6):
        bench.send_trigger(*bench.trigger_for_frame(frame))
    await bench.finish()
    bench.assert_clean()
    # the newest frame is base + 12, so base + 5 is seven frames old and the last that the ring of eight holds
    expected = [VALID, VALID, EXPIRED, VALID, VALID]
    for number, state in enumerate(expected):
        assert set(states_of(bench, number).values()) == {state}, f"dump {number}: {states_of(bench, number)}"


@cocotb.test()
async def test_frames_across_32_bits(dut):
    """Frames on both sides of 2^32, so the age of a frame borrows from the high half of the frame number."""
    await high_frames(dut, 23, (1 << 32) - 3)


@cocotb.test()
async def test_frames_near_the_top_of_the_index(dut):
    """Sample indices from just below 2^63 to past it."""
    await high_frames(dut, 24, (1 << 59) - 3)
