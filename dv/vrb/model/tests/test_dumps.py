"""Dumps, reads and writes of hand-written timelines, and the faults the model must catch in them."""

from mfb_vrb_model import EXPIRED, MISSING, READ_ERROR, UNWRITTEN, VALID, VrbModel, make_word1

from timeline import Timeline, header

WORD1 = make_word1(level=0, trial=0, beam=0)


def stored_ring(frames=range(4), f=3):
    line = Timeline(f=f)
    line.configure()
    line.send_and_store(0, frames)
    return line


def dump_frame(line, frame, read=True, state=VALID, word1=WORD1, sequence=0, between=None):
    """Trigger at sample 16 * frame + 4 with RATIO 1.0, so every channel's window is one frame."""
    word0 = 16 * frame + 4
    line.trigger(word0, word1)
    line.dump_beat(word0 | word1 << 64, 1)
    line.dump_beat(sequence | (16 * frame + 4) << 64, 1)
    counts = [0] * 5
    for channel in range(line.build.channels):
        data = line.read(0, channel, frame) if (read(channel) if callable(read) else read) else []
        if between is not None:
            between(line, channel)
        channel_state = state(channel) if callable(state) else state
        line.packet_beat(0, channel, frame, channel_state, data if channel_state == VALID else ())
        counts[channel_state] += 1
    line.trailer(counts, sequence)
    return counts


def replay(line, **options):
    return VrbModel(line.build, **options).run(line.trace)


def test_valid_dump():
    line = stored_ring()
    dump_frame(line, 1)
    model = replay(line)
    assert model.errors == []
    assert model.ambiguous == []
    assert model.counters["CNT_VALID"] == 16 and model.counters["CNT_DUMP"] == 1
    assert model.counters["CNT_PKT"] == 64 and model.counters["CNT_TRIG"] == 1
    assert model.irq_status == 1


def test_changed_data_beat_is_caught():
    line = stored_ring()
    dump_frame(line, 1)
    cycle, data, kind, last = line.trace.dump[5]
    assert kind == 0
    line.trace.dump[5] = (cycle, data ^ 1, kind, last)
    assert any("data beat" in error for error in replay(line).errors)


def test_foreign_tag_is_missing():
    line = stored_ring()
    line.tag_override = True
    dump_frame(line, 1, state=lambda channel: MISSING if channel == 3 else VALID)
    # the tag read of channel 3 returns a tag of another epoch
    tag_reads = [number for number, (_, _, _, last) in enumerate(line.trace.r) if last]
    index = tag_reads[2 * 3]
    cycle, data, resp, last = line.trace.r[index]
    line.trace.r[index] = (cycle, data ^ 1 << 88, resp, last)
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_MISSING"] == 1 and model.counters["CNT_VALID"] == 15


def test_valid_with_foreign_tag_is_caught():
    line = stored_ring()
    dump_frame(line, 1)
    tag_reads = [number for number, (_, _, _, last) in enumerate(line.trace.r) if last]
    cycle, data, resp, last = line.trace.r[tag_reads[0]]
    line.trace.r[tag_reads[0]] = (cycle, data ^ 1 << 104, resp, last)
    assert any("model gives missing" in error for error in replay(line).errors)


def test_read_error_response():
    line = stored_ring()
    line.trigger(20, WORD1)
    line.dump_beat(20 | WORD1 << 64, 1)
    line.dump_beat(20 << 64, 1)
    counts = [0] * 5
    for channel in range(16):
        data = line.read(0, channel, 1, resp=2 if channel == 0 else 0)
        state = READ_ERROR if channel == 0 else VALID
        line.packet_beat(0, channel, 1, state, data if state == VALID else ())
        counts[state] += 1
    line.trailer(counts)
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_READ_ERROR"] == 1 and model.counters["CNT_RD_ERR"] == 1
    assert model.irq_status == 0b101


def test_header_during_read_expires_the_frame():
    line = stored_ring()

    def overwrite(line, channel):
        if channel == 0:
            # frame 9 makes frame 1 more than seven frames old while channel 0's read is in flight
            cycle, data, resp, last = line.trace.r.pop()
            line.send(0, 5, 9)
            line.store(0, 5, 9)
            line.trace.r.append((line.tick(), data, resp, last))
    # every later channel is read too, and its recheck sees frame 1 expired
    dump_frame(line, 1, state=EXPIRED, between=overwrite)
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_EXPIRED"] == 16


def test_header_at_the_last_beat_does_not_count():
    line = stored_ring()

    def same_edge(line, channel):
        if channel == 0:
            cycle = line.trace.r[-1][0]
            line.trace.volt.append((cycle, header(0, 5, 9, line.build), 1))
    dump_frame(line, 1, between=same_edge)
    model = replay(line)
    assert not [error for error in model.errors if "beam 0 channel 0 frame 1" in error]


def test_read_before_landing_is_caught():
    line = stored_ring(frames=range(3))
    dump_frame(line, 1)
    assert any("before the frame landed" in error for error in replay(line).errors)


def test_frame_that_never_lands_is_not_written():
    line = stored_ring()
    dump_frame(line, 6, read=False, state=UNWRITTEN)
    model = replay(line)
    assert model.errors == [] and model.ambiguous == []
    assert model.counters["CNT_UNWRITTEN"] == 16


def test_old_frame_expired_without_read():
    line = stored_ring(frames=range(10))
    dump_frame(line, 1, read=False, state=EXPIRED)
    model = replay(line)
    assert model.errors == [] and model.ambiguous == []
    line = stored_ring(frames=range(10))
    dump_frame(line, 1, read=False, state=UNWRITTEN)
    assert any("model allows expired" in error for error in replay(line).errors)


def test_restart_during_read_expires():
    line = stored_ring()

    def restart(line, channel):
        if channel == 2:
            cycle, data, resp, last = line.trace.r.pop()
            line.send(0, 7, 0, restart=True)
            line.store(0, 7, 0)
            line.trace.r.append((line.tick(), data, resp, last))
    # Channel 2's read spans the restart. Later channels wait for frame 1 of the new start, which never lands.
    dump_frame(line, 1, read=lambda channel: channel <= 2,
               state=lambda channel: VALID if channel < 2 else EXPIRED if channel == 2 else UNWRITTEN,
               between=restart)
    model = replay(line)
    assert model.errors == [] and model.ambiguous == []
    assert model.counters["CNT_EXPIRED"] == 1 and model.counters["CNT_UNWRITTEN"] == 13
    line = stored_ring()
    dump_frame(line, 1, read=lambda channel: channel <= 2, state=lambda channel: VALID if channel <= 2 else UNWRITTEN,
               between=restart)
    assert any("channel 2 frame 1 is valid after its read" in error for error in replay(line).errors)


def test_unwritten_packet_is_a_room_drop_only_when_allowed():
    line = Timeline(f=3)
    line.configure()
    for channel in range(3):
        line.send(0, channel, 0)
    line.store(0, 0, 0)
    line.store(0, 1, 0)
    assert any("never written" in error for error in replay(line).errors)
    model = replay(line, allow_room_drops=True)
    assert model.errors == [] and model.counters["CNT_PKT_ROOM"] == 1 and model.irq_status == 0b010


def test_tag_before_data_response_is_caught():
    line = Timeline(f=3)
    line.configure()
    line.send(0, 0, 0)
    line.store(0, 0, 0)
    aw = line.trace.aw
    b = line.trace.b
    # move the tag burst ahead of the data burst's response
    tag_cycle = b[0][0] - 1
    aw[1] = (tag_cycle,) + aw[1][1:]
    assert any("write burst" in error for error in replay(line).errors)


def test_data_write_error_leaves_the_tag_unwritten():
    line = Timeline(f=3)
    line.configure()
    line.send(0, 0, 0)
    line.store(0, 0, 0, data_resp=2)
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_WR_ERR"] == 1 and model.counters["CNT_PKT"] == 0 and model.irq_status == 0b100


def wait_at_limit(limit, read):
    """A dump from idle whose first packet's frame lands with a tag response 56 clocks after the trigger, and whose
    other channels point far above the stream. The first packet is reported read or not written."""
    delays = [channel * 64 * 256 for channel in range(16)]
    line = Timeline(f=3)
    line.configure(wait_limit=limit, delays=delays)
    frame = 1
    word0, word1 = 16 * frame + 4, make_word1(level=0, trial=1, beam=0)
    line.trigger(word0, word1)
    accept = line.cycle
    line.send(0, 0, frame)
    line.send(0, 0, frame + 2)
    line.cycle = accept + 47
    line.store(0, 0, frame)
    assert line.trace.b[-1][0] == accept + 56
    line.store(0, 0, frame + 2)
    line.cycle = max(line.cycle, accept + 64)
    line.dump_beat(word0 | word1 << 64, 1)
    line.dump_beat(word0 << 64, 1)
    data = line.read(0, 0, frame) if read else ()
    line.packet_beat(0, 0, frame, VALID if read else UNWRITTEN, data)
    for channel in range(1, 16):
        line.packet_beat(0, channel, frame + 4 * channel, UNWRITTEN)
    line.trailer([int(read), 0, 0, 16 - int(read), 0])
    return line


def test_wait_decided_at_its_exact_test():
    # the test at 63 sees the frame landed, and the limit of 32 has not run out at the test at 60
    assert replay(wait_at_limit(32, read=True)).errors == []
    assert any("without a read" in error for error in replay(wait_at_limit(32, read=False)).errors)
    # a limit of 31 has run out at the test at 60, where the frame has not landed
    assert replay(wait_at_limit(31, read=False)).errors == []
    assert any("after its wait limit ran out" in error for error in replay(wait_at_limit(31, read=True)).errors)


def first_packet_dump(line, frame, word0, word1, state, data=()):
    """Dump beats of a dump whose first packet is channel 0 of the frame and whose other channels are not written."""
    line.dump_beat(word0 | word1 << 64, 1)
    line.dump_beat(word0 << 64, 1)
    line.packet_beat(0, 0, frame, state, data)
    for channel in range(1, 16):
        line.packet_beat(0, channel, frame + 4 * channel, UNWRITTEN)
    counts = [0] * 5
    counts[state] += 1
    counts[UNWRITTEN] += 15
    line.trailer(counts)


def wait_for_landing_header(clock, read, limit=31):
    """Like wait_at_limit, but the frame's own packet has ended its writes before the trigger and the header of the
    frame two above, accepted the given number of clocks after the trigger, completes the landing."""
    delays = [channel * 64 * 256 for channel in range(16)]
    line = Timeline(f=3)
    line.configure(wait_limit=limit, delays=delays)
    frame = 1
    line.send(0, 0, frame)
    line.store(0, 0, frame)
    word0, word1 = 16 * frame + 4, make_word1(level=0, trial=1, beam=0)
    line.trigger(word0, word1)
    accept = line.cycle
    line.cycle = accept + clock - 1
    line.send(0, 0, frame + 2)
    assert line.trace.volt[-line.build.data_beats - 1][0] == accept + clock
    line.store(0, 0, frame + 2)
    line.cycle = max(line.cycle, accept + 64)
    data = line.read(0, 0, frame) if read else ()
    first_packet_dump(line, frame, word0, word1, VALID if read else UNWRITTEN, data)
    return line


def test_wait_sees_a_landing_header_six_clocks_late():
    # the test at 60, where a limit of 31 runs out, sees a header at 54 and not one at 55
    assert replay(wait_for_landing_header(54, read=True)).errors == []
    assert any("without a read" in error for error in replay(wait_for_landing_header(54, read=False)).errors)
    assert replay(wait_for_landing_header(55, read=False)).errors == []
    assert any("after its wait limit ran out" in error
               for error in replay(wait_for_landing_header(55, read=True)).errors)


def expire_at_limit(clock, state):
    """A dump from idle whose first packet waits for frame 1 of a ring of four frames. Its own packet's writes are
    held until after the dump, so it never lands, and a header of frame 5, which expires it, is accepted the given
    number of clocks after the trigger."""
    delays = [channel * 64 * 256 for channel in range(16)]
    line = Timeline(f=2)
    line.configure(wait_limit=31, delays=delays)
    frame = 1
    line.send(0, 0, frame)
    word0, word1 = 16 * frame + 4, make_word1(level=0, trial=1, beam=0)
    line.trigger(word0, word1)
    accept = line.cycle
    line.cycle = accept + clock - 1
    line.send(0, 0, frame + 4)
    line.cycle = max(line.cycle, accept + 64)
    first_packet_dump(line, frame, word0, word1, state)
    line.store(0, 0, frame)
    line.store(0, 0, frame + 4)
    return line


def test_wait_applies_rule_1_five_clocks_late():
    # the test at 60 expires the packet with a header at 55, and gives not written with one at 56
    assert replay(expire_at_limit(55, EXPIRED)).errors == []
    assert any("without a read" in error for error in replay(expire_at_limit(55, UNWRITTEN)).errors)
    assert replay(expire_at_limit(56, UNWRITTEN)).errors == []
    assert any("without a read" in error for error in replay(expire_at_limit(56, EXPIRED)).errors)
