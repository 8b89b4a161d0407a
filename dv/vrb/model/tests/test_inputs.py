"""Framing, frame tracking, triggers and register rules of the model."""

from mfb_vrb_model import ADDRESS, VrbBuild, VrbModel, make_word1

from timeline import DATA_BASE, TAG_BASE, Timeline, header, payload


def replay(line, **options):
    return VrbModel(line.build, **options).run(line.trace)


def test_framing_errors_count_once_each():
    line = Timeline(f=3)
    line.configure()
    build = line.build
    line.trace.volt.append((line.tick(), 7, 0))
    line.trace.volt.append((line.tick(), 8, 0))
    line.send(0, 0, 0, beats=payload(0, 0, 0, build)[:2])
    line.send(5, 0, 1)
    line.trace.volt.append((line.tick(), header(0, 0, 0, build) | 3, 1))
    line.trace.volt.append((line.tick(), 1, 0))
    line.send(0, 1, 0)
    line.store(0, 1, 0)
    line.trace.volt.append((line.tick(), 9, 0))
    line.trace.volt.append((line.tick(), 9, 0))
    model = replay(line)
    assert model.errors == []
    # stray run, short packet, bad beam, unaligned index, stray run after a complete packet
    assert model.counters["CNT_FRAMING"] == 5
    assert model.counters["CNT_PKT"] == 1


def test_late_gap_and_idle_packets():
    line = Timeline(f=3)
    line.configure()
    line.send_and_store(0, [0, 1, 3], channels=[0])
    line.send(0, 0, 1)
    line.send(0, 0, 2)
    line.store(0, 0, 2)
    line.write("CTRL", 0)
    line.send(0, 0, 4)
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_PKT_GAP"] == 1
    assert model.counters["CNT_PKT_LATE"] == 1
    assert model.counters["CNT_PKT_IDLE"] == 1
    assert model.counters["CNT_PKT"] == 4


def test_trigger_framing_and_drops():
    line = Timeline(f=3)
    line.configure()
    trace = line.trace
    trace.trig.append((line.tick(), 1, 1))
    trace.trig.append((line.tick(), 2, 0))
    trace.trig.append((line.tick(), 3, 0))
    line.trigger(4, make_word1(0, 0, beam=3))
    line.write("CTRL", 0)
    line.trigger(4, make_word1(0, 0, beam=0))
    model = replay(line)
    assert model.errors == []
    # lone word 1, a pair without tlast, a beam outside the build, and one while disabled
    assert model.counters["CNT_TRIG_DROP"] == 4
    assert model.counters["CNT_TRIG"] == 0
    assert model.irq_status == 0b010


def test_register_rules():
    line = Timeline(f=3)
    line.write("F", 1, resp=2)
    line.write("F", 25, resp=2)
    line.write("F", 24)
    line.write("DELAY_INDEX", 16, resp=2)
    line.write("STATUS", 0, resp=2)
    line.write("CNT_PKT", 0, resp=2)
    line.trace.reg_writes.append((line.tick(), line.tick(), 0x0FC, 0, 0xF, 2))
    line.configure()
    line.write("EPOCH", 1, resp=2)
    line.write("F", 3, resp=2)
    line.trigger(100, make_word1(0, 0, 0))
    line.write("PRE", 4, resp=2)
    line.write("DELAY_DATA", 4, resp=2)
    line.write("IRQ_ENABLE", 7)
    line.write("CTRL", 0)
    line.write("CTRL", 1, resp=2)
    model = replay(line)
    assert model.errors[:-1] == [], model.errors
    # the queued trigger never gives a dump in this timeline
    assert "never gave a dump" in model.errors[-1]


def test_refused_write_answered_okay_is_caught():
    line = Timeline(f=3)
    line.configure()
    line.write("EPOCH", 1, resp=0)
    assert any("write EPOCH" in error for error in replay(line).errors)


def test_counter_clear_and_interrupt_clear():
    line = Timeline(f=3)
    line.configure()
    line.trigger(1, make_word1(0, 0, beam=7))
    line.write("IRQ_STATUS", 0b010)
    line.write("CTRL", 0x11)
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_TRIG_DROP"] == 0 and model.irq_status == 0


def test_partial_strobes():
    line = Timeline(f=3)
    line.write("PRE", 0x11223344)
    line.write("PRE", 0xAABBCCDD, strb=0b0100)
    model = replay(line)
    assert model.read_value("PRE") == (0x11BB3344, 0)
    assert model.read_value("ID")[0] == 0x56520001
    assert VrbModel(VrbBuild.large()).run(Timeline(VrbBuild.large()).trace).read_value("ID")[0] == 0x56520101
    assert ADDRESS["CNT_CUT"] == 0x140


def test_enable_takes_effect_at_the_response_edge():
    line = Timeline(f=3)
    line.write("EPOCH", 3)
    line.write("F", 3)
    line.write("DATA_BASE_LO", DATA_BASE)
    line.write("TAG_BASE_LO", TAG_BASE)
    accept = line.tick()
    response = accept + 3
    line.trace.reg_writes.append((accept, response, ADDRESS["CTRL"], 1, 0xF, 0))
    # a header at the response edge still sees the block disabled, the next one is taken
    line.trace.volt.append((response, header(0, 0, 0, line.build), 1))
    line.cycle = response
    for beat in payload(0, 0, 0, line.build):
        line.trace.volt.append((line.tick(), beat, 0))
    line.send(0, 1, 0)
    line.epoch = 3
    line.store(0, 1, 0)
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_PKT_IDLE"] == 1 and model.counters["CNT_PKT"] == 1


def test_counter_event_meeting_the_clear_is_lost():
    line = Timeline(f=3)
    line.configure()
    accept = line.tick()
    response = accept + 2
    line.trace.reg_writes.append((accept, response, ADDRESS["CTRL"], 0x11, 0xF, 0))
    line.trace.trig.append((response - 1, 1, 0))
    line.trace.trig.append((response, make_word1(0, 0, beam=6), 1))
    line.cycle = response
    line.trigger(1, make_word1(0, 0, beam=6))
    model = replay(line)
    assert model.errors == []
    assert model.counters["CNT_TRIG_DROP"] == 1


def test_interrupt_event_meeting_its_clear_stays_set():
    line = Timeline(f=3)
    line.configure()
    line.trigger(1, make_word1(0, 0, beam=6))
    accept = line.tick()
    response = accept + 2
    line.trace.reg_writes.append((accept, response, ADDRESS["IRQ_STATUS"], 0x2, 0xF, 0))
    line.trace.trig.append((response - 1, 1, 0))
    line.trace.trig.append((response, make_word1(0, 0, beam=6), 1))
    model = replay(line)
    assert model.errors == [] and model.irq_status == 0b010


def test_malformed_packet_takes_its_data_beats():
    line = Timeline(f=3)
    line.configure()
    build = line.build
    line.send(0, 0, 0, beats=payload(0, 0, 0, build) + [1, 2])
    line.trace.volt[-build.data_beats - 3] = (line.trace.volt[-build.data_beats - 3][0],
                                              header(build.beams, 0, 0, build), 1)
    line.send(0, 1, 0, beats=payload(0, 1, 0, build)[:1])
    line.trace.volt[-2] = (line.trace.volt[-2][0], header(0, 1, 0, build) | 1, 1)
    model = replay(line)
    assert model.errors == []
    # the malformed packet, the stray run after its four beats, and the short malformed packet once
    assert model.counters["CNT_FRAMING"] == 3


def test_room_drop_needs_two_packets_held():
    line = Timeline(f=3)
    line.configure()
    for channel in range(3):
        line.send(0, channel, 0)
    for channel in (0, 2):
        line.store(0, channel, 0)
    model = replay(line, allow_room_drops=True)
    assert any("dropped for room with" in error for error in model.errors)
    line = Timeline(f=3)
    line.configure()
    # writes held back until after the third header: the first two packets still hold their places
    line.send(0, 0, 0)
    line.send(0, 1, 0)
    line.send(0, 2, 0)
    line.store(0, 0, 0)
    line.store(0, 1, 0)
    model = replay(line, allow_room_drops=True)
    assert model.errors == [] and model.counters["CNT_PKT_ROOM"] == 1


def room_timeline(offset):
    """Two packets held while the first one's data burst goes out, and a third header offset clocks after the edge
    that accepts that burst's last data beat but one."""
    line = Timeline(f=3)
    line.configure()
    build = line.build
    line.send(0, 0, 0)
    line.send(0, 1, 0)
    slot = line.slot(0, 0, 0)
    line.trace.aw.append((line.tick(), DATA_BASE + slot * build.packet_bytes, build.data_beats - 1, 4, 1, 0))
    beats = payload(0, 0, 0, build)
    edges = [line.tick() for _ in beats]
    for number, (edge, beat) in enumerate(zip(edges, beats)):
        line.trace.w.append((edge, beat, 0xFFFF, int(number == build.data_beats - 1)))
    arrival = edges[build.data_beats - 2] + offset
    line.trace.volt.append((arrival, header(0, 2, 0, build), 1))
    for number, beat in enumerate(payload(0, 2, 0, build)):
        line.trace.volt.append((arrival + 1 + number, beat, 0))
    line.cycle = max(line.cycle, arrival + build.data_beats)
    line.trace.b.append((line.tick(), 0))
    line.trace.aw.append((line.tick(), TAG_BASE + slot * 16, 0, 4, 1, 0))
    line.trace.w.append((line.tick(), line.tag(0, 0, 0), 0xFFFF, 1))
    line.trace.b.append((line.tick(), 0))
    line.store(0, 1, 0)
    return line


def test_room_frees_at_last_data_beat_but_one():
    early = room_timeline(-1)
    model = replay(early, allow_room_drops=True)
    assert model.errors == [] and model.counters["CNT_PKT_ROOM"] == 1
    on_time = room_timeline(0)
    on_time.store(0, 2, 0)
    model = replay(on_time)
    assert model.errors == [] and model.counters["CNT_PKT_ROOM"] == 0
    # the early header kept against the rule
    early.store(0, 2, 0)
    model = replay(early, allow_room_drops=True)
    assert any("kept with two packets holding a place" in error for error in model.errors)
