"""Input side: framing errors, late packets and gaps, a full packet FIFO, the trigger queue and trigger drops."""

import cocotb

from vrb_model import VALID

from vrb_bench import VrbBench, landed_ring, volt_header, wait_writes


@cocotb.test()
async def test_framing_errors(dut):
    """Each framing error is counted once and none of the dropped packets reaches memory."""
    bench = VrbBench(dut, seed=51)
    build = await bench.start()
    await bench.configure(f=3)
    samples = build.samples
    beats = [(0x1111, 0), (0x2222, 0)]
    beats += bench.packet_beats(0, 0, 0, header=volt_header(build.beams, 0, 0, samples))
    beats += bench.packet_beats(0, 0, 0, header=volt_header(0, build.channels, 0, samples))
    beats += bench.packet_beats(0, 0, 0, header=volt_header(0, 0, 0, samples) + 4)
    beats += bench.packet_beats(0, 1, 0, data_beats=build.data_beats - 2)
    beats += bench.packet_beats(0, 2, 0)
    beats += [(0x3333, 0), (0x4444, 0), (0x5555, 0)]
    beats += bench.packet_beats(0, 3, 0)
    bench.send_beats(beats)
    await landed_ring(bench, [0], range(1, 3))
    counters = await bench.finish()
    bench.assert_clean()
    assert counters["CNT_FRAMING"] == 6, counters
    assert counters["CNT_PKT"] == 2 + 2 * build.channels, counters


@cocotb.test()
async def test_late_packets_and_gaps(dut):
    """A channel of frame N - 1 is still taken after frame N opens, one of N - 2 is late, and a jump of three
    frames counts one gap."""
    bench = VrbBench(dut, seed=52)
    build = await bench.start()
    await bench.configure(f=3)
    bench.send_frames(0, [0])
    bench.send_frames(0, [1], skip={(1, 4)})
    bench.send_frames(0, [2], channels=[0])
    bench.send_beats(bench.packet_beats(0, 4, 1))
    bench.send_frames(0, [3], channels=[1])
    bench.send_beats(bench.packet_beats(0, 5, 1))
    bench.send_frames(0, [6], channels=[2])
    await landed_ring(bench, [0], [])
    counters = await bench.finish()
    bench.assert_clean()
    assert counters["CNT_PKT_LATE"] == 1 and counters["CNT_PKT_GAP"] == 1, counters
    assert counters["CNT_PKT"] == 2 * build.channels + 3, counters


@cocotb.test()
async def test_full_packet_fifo(dut):
    """The memory takes no W beat, so the packet FIFO holds two packets and every later one is dropped whole and
    counted, while tready stays high."""
    bench = VrbBench(dut, seed=53, allow_room_drops=True)
    build = await bench.start()
    await bench.configure(f=3)
    bench.env.memory.w_stalled = True
    bench.send_frames(0, range(3))
    await bench.wait_streams()
    bench.env.memory.w_stalled = False
    await wait_writes(bench)
    await landed_ring(bench, [0], range(3, 5))
    counters = await bench.finish()
    bench.assert_clean()
    assert counters["CNT_PKT_ROOM"] == 3 * build.channels - 2, counters
    assert bench.env.volt.not_ready == 0, f"tready was low for {bench.env.volt.not_ready} clocks"
    assert bench.model.irq_status & 0b010


@cocotb.test()
async def test_full_trigger_queue(dut):
    """Triggers pile up behind a stalled dump stream. tready goes low and no trigger is lost."""
    bench = VrbBench(dut, seed=54, dump_ready=0.0)
    build = await bench.start()
    await bench.configure(f=3)
    await landed_ring(bench, [0], range(4))
    count = 3 * build.trigger_queue
    for number in range(count):
        bench.send_trigger(*bench.trigger_for_frame(1 + number % 2))
    await bench.env.cycles(2000)
    assert bench.env.trig.not_ready > 0, "tready never went low with the queue full"
    bench.env.sink.ready = 0.9
    counters = await bench.finish()
    bench.assert_clean()
    assert counters["CNT_TRIG"] == count and counters["CNT_TRIG_DROP"] == 0, counters
    assert counters["CNT_DUMP"] == count


@cocotb.test()
async def test_trigger_drops(dut):
    """A lone word 1, a word 0 without a following tlast, a beam outside the build and triggers while disabled are
    each dropped and counted, and a good trigger after them still gives its dump."""
    bench = VrbBench(dut, seed=55)
    build = await bench.start()
    await bench.configure(f=3, enable=False)
    bench.send_trigger(*bench.trigger_for_frame(1), dumped=False)
    await bench.wait_streams()
    await bench.write("CTRL", 1)
    await landed_ring(bench, [0], range(4))
    trig = bench.env.trig.queue
    trig.extend([(5, 1), (6, 0), (7, 0)])
    for beam in range(build.beams, 8):
        bench.send_trigger(*bench.trigger_for_frame(1, beam=beam), dumped=False)
    bench.send_trigger(*bench.trigger_for_frame(1))
    counters = await bench.finish()
    bench.assert_clean()
    assert counters["CNT_TRIG_DROP"] == 3 + 8 - build.beams, counters
    assert counters["CNT_TRIG"] == 1 and counters["CNT_DUMP"] == 1, counters


@cocotb.test()
async def test_packets_while_disabled(dut):
    """Packets before enable are dropped and counted, and nothing reaches memory."""
    bench = VrbBench(dut, seed=56)
    build = await bench.start()
    await bench.configure(f=3, enable=False)
    bench.send_frames(0, range(2))
    await bench.wait_streams()
    counters = await bench.finish()
    bench.assert_clean()
    assert counters["CNT_PKT_IDLE"] == 2 * build.channels and not bench.env.trace.aw, counters


@cocotb.test()
async def test_room_drop_with_tag_outstanding(dut):
    """The memory stops taking W beats just after the data response of frame 4's last packet, so that packet's tag
    write is outstanding while frames 5 and 6 arrive and all but two of their packets are dropped for room. A trigger
    for frame 4 waits for the tag and then dumps every channel valid."""
    bench = VrbBench(dut, seed=57, allow_room_drops=True)
    build = await bench.start()
    await bench.configure(f=3, wait_limit=60000)
    await landed_ring(bench, [0], range(4))
    env = bench.env
    memory = env.memory
    data_responses = []

    def stall_after_last_data(address, beats):
        if beats == build.data_beats:
            data_responses.append(address)
            if len(data_responses) == build.channels:
                memory.w_stalled = True
    memory.after_response = stall_after_last_data
    bench.send_frames(0, [4])
    await env.wait_until(lambda: memory.w_stalled, 20000, "the last data response of frame 4")
    bench.send_frames(0, [5, 6])
    bench.send_trigger(*bench.trigger_for_frame(4))
    await bench.wait_streams()
    await env.cycles(2000)
    assert env.sink.trailers == 0, "frame 4 was dumped before its last tag was written"
    memory.after_response = None
    memory.w_stalled = False
    counters = await bench.finish()
    bench.assert_clean()
    states = {packet[3] for packet in bench.dumps_seen()[0]["packets"]}
    assert states == {VALID}, f"states {states}"
    assert counters["CNT_PKT_ROOM"] == 2 * build.channels - 2, counters
