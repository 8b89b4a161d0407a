"""Decisions at their exact clock: a register write as the block turns idle, a header as a FIFO place frees, and a
wait that ends at its limit."""

import cocotb

from vrb_model import STATE_NAMES, UNWRITTEN, VALID

from vrb_bench import OKAY, SLVERR, TAG_BASE, VrbBench, wait_writes

# A write that needs idle is refused up to and including the edge after the last trailer
IDLE_AFTER_TRAILER = 2

# Wait timing of the specification: the first test of a dump from idle after the trigger, the test period, how old a
# response and a header that complete a landing a test sees, and when the limit has run out after the first test that
# found the packet waiting
FIRST_TEST = 27
WAIT_TEST_PERIOD = 3
RESPONSE_SEEN = 7
HEADER_SEEN = 6
WAIT_LIMIT_AFTER = 2


@cocotb.test()
async def test_write_as_idle_rises(dut):
    """Short dumps of a beam that has had no packet, so every packet waits out a limit of four clocks. The dump
    stream holds each trailer back, and a write of PRE is accepted a few clocks before, at, or after the edge that
    takes the trailer. It is refused up to the edge after the trailer and accepted from the second edge on."""
    bench = VrbBench(dut, seed=121, write_latency=20, read_latency=20)
    build = await bench.start()
    await bench.configure(f=2, wait_limit=4)
    env = bench.env
    sink = env.sink
    beats = 2 + build.channels + 1
    outcomes = {}

    for offset in range(-3, 5):
        # everything but the trailer, then hold
        sink.hold_from = len(env.trace.dump) + beats - 1
        bench.send_trigger(*bench.trigger_for_frame(0))
        await env.wait_until(lambda: len(env.trace.dump) == sink.hold_from and int(dut.m_axis_dump_tvalid.value)
                             and int(dut.m_axis_dump_tlast.value), 2000, "the trailer to be offered")
        writes = len(env.trace.reg_writes)
        if offset <= 0:
            write = cocotb.start_soon(bench.write("PRE", 0, expect=None))
            await env.cycles(-offset)
            sink.hold_from = None
        else:
            sink.hold_from = None
            await env.cycles(offset)
            write = cocotb.start_soon(bench.write("PRE", 0, expect=None))
        resp = await write
        await bench.wait_dumps(bench.triggers_sent, limit=2000)

        trailer = env.trace.dump[-1][0]
        accept = env.trace.reg_writes[writes][0]
        after = accept - trailer
        expected = OKAY if after >= IDLE_AFTER_TRAILER else SLVERR
        env.log.info("write accepted %d clocks after the trailer: %s", after, "OKAY" if resp == OKAY else "SLVERR")
        assert resp == expected, f"write {after} clocks after the trailer answered {resp}, expected {expected}"
        outcomes[after] = resp

    counters = await bench.finish()
    bench.assert_clean()
    assert {0, 1, 2} <= set(outcomes), f"the writes came at {sorted(outcomes)} clocks after the trailer"
    assert counters["CNT_DUMP"] == len(range(-3, 5)), counters


@cocotb.test()
async def test_room_frees_at_last_data_beat_but_one(dut):
    """The memory holds W back while two packets fill the FIFO. W is then let go and a third header arrives a few
    clocks before or after the edge that takes the first packet's last data beat but one, which frees its place.
    The header finds room from that edge on, and is dropped for room before it."""
    bench = VrbBench(dut, seed=122, allow_room_drops=True, write_latency=20)
    build = await bench.start()
    await bench.configure(f=3)
    env = bench.env
    memory = env.memory
    outcomes = {}

    for gap in range(6):
        frame = gap
        memory.w_stalled = True
        bursts = len(env.trace.aw)
        beats = len(env.trace.w)
        bench.send_beats(bench.packet_beats(0, 0, frame) + bench.packet_beats(0, 1, frame))
        await bench.wait_streams()
        await env.cycles(12)
        headers = len(env.trace.volt)
        third = bench.packet_beats(0, 2, frame)
        bench.send_beats([None] * gap + third)
        memory.w_stalled = False
        await bench.wait_streams()
        await wait_writes(bench)

        assert env.trace.volt[headers][1] == third[0][0], "the third header is not where the test put it"
        arrival = env.trace.volt[headers][0]
        freed = env.trace.w[beats + build.data_beats - 2][0]
        data_writes = [burst for burst in env.trace.aw[bursts:] if burst[2] == build.data_beats - 1]
        kept = len(data_writes) == 3
        after = arrival - freed
        env.log.info("third header %d clocks after the place was freed: %s", after, "kept" if kept else "dropped")
        assert kept == (after >= 0), f"a header {after} clocks after the place was freed was " \
                                     f"{'kept' if kept else 'dropped for room'}"
        outcomes[after] = kept

    await bench.finish()
    bench.assert_clean()
    assert {-1, 0} <= set(outcomes), f"the headers came at {sorted(outcomes)} clocks after the place was freed"


@cocotb.test()
async def test_wait_ends_at_its_limit(dut):
    """Dumps from idle whose first packet waits for a frame that lands close to the wait limit. The other channels
    point far above the stream, so they wait out the limit. Over a sweep of limits and landing clocks, the first
    packet is read when a test finds its frame landed before the limit has run out at an earlier test, and is not
    written otherwise."""
    bench = VrbBench(dut, seed=123, write_latency=20, read_latency=20)
    build = await bench.start()
    env = bench.env
    delays = [channel * 64 * 256 for channel in range(build.channels)]
    await bench.configure(f=4, wait_limit=100, delays=delays)
    outcomes = set()
    trial = 0

    for gap in range(3):
        for limit in range(30, 35):
            frame = 8 * trial + 8
            trial += 1
            await bench.write("WAIT_LIMIT", limit)
            triggers = len(env.trace.trig)
            bursts = len(env.trace.aw)
            bench.send_trigger(*bench.trigger_words(frame * build.samples + build.samples // 2, trial=1))
            bench.send_beats([None] * gap + bench.packet_beats(0, 0, frame) + bench.packet_beats(0, 0, frame + 2))
            await bench.wait_dumps(bench.triggers_sent, limit=5000)
            await wait_writes(bench)

            # the frame lands with its tag's response, which comes in burst order
            accept = env.trace.trig[triggers + 1][0]
            tag_address = TAG_BASE + (frame % 16) * build.channels * 16
            tag = next(number for number in range(bursts, len(env.trace.aw)) if env.trace.aw[number][1] == tag_address)
            response = env.trace.b[tag][0]

            first = accept + FIRST_TEST
            test = first
            while True:
                if response <= test - RESPONSE_SEEN:
                    expected = VALID
                    break
                if test >= first + limit + WAIT_LIMIT_AFTER:
                    expected = UNWRITTEN
                    break
                test += WAIT_TEST_PERIOD
            state = bench.dumps_seen()[-1]["packets"][0][3]
            env.log.info("limit %d, response %d clocks after the trigger: %s at the test %d clocks after it, the "
                         "limit out from %d", limit, response - accept, STATE_NAMES[state], test - accept,
                         first + limit + WAIT_LIMIT_AFTER - accept)
            assert state == expected, f"first packet {STATE_NAMES[state]}, expected {STATE_NAMES[expected]}"
            outcomes.add((state, test == first + limit + WAIT_LIMIT_AFTER))

    await bench.finish()
    bench.assert_clean()
    assert (VALID, True) in outcomes and (UNWRITTEN, True) in outcomes, \
        f"no read and no limit at the very test that runs the limit out: {outcomes}"


@cocotb.test()
async def test_wait_sees_a_landing_header(dut):
    """Dumps from idle whose first packet waits for a frame whose own packet has ended its writes, so the header of
    the frame two above completes the landing, at a sweep of clocks after the trigger. With a limit of 31 the packet
    is read when a test sees the header by the test that runs the limit out, and is not written otherwise. With a
    long limit the tag read follows the first test that sees the header."""
    bench = VrbBench(dut, seed=124, write_latency=20, read_latency=20)
    build = await bench.start()
    env = bench.env
    delays = [channel * 64 * 256 for channel in range(build.channels)]
    await bench.configure(f=4, wait_limit=100, delays=delays)
    runs = []
    trial = 0
    packets = 0

    for limit in (31, 1000):
        for gap in range(48, 62):
            frame = 8 * trial + 8
            trial += 1
            await bench.write("WAIT_LIMIT", limit)

            # every packet so far ends its writes, data and tag, before the trigger
            bench.send_beats(bench.packet_beats(0, 0, frame))
            packets += 1
            await env.wait_until(lambda: len(env.trace.b) >= 2 * packets, 2000, "every tag response")
            await env.cycles(10)

            triggers = len(env.trace.trig)
            headers = len(env.trace.volt)
            reads = len(env.trace.ar)
            bench.send_trigger(*bench.trigger_words(frame * build.samples + build.samples // 2, trial=1))
            bench.send_beats([None] * gap + bench.packet_beats(0, 0, frame + 2))
            packets += 1
            await bench.wait_dumps(bench.triggers_sent, limit=5000)

            accept = env.trace.trig[triggers + 1][0]
            header = env.trace.volt[headers][0]
            tag_address = TAG_BASE + (frame % 16) * build.channels * 16
            tag_read = next((beat[0] for beat in env.trace.ar[reads:] if beat[1] == tag_address), None)
            state = bench.dumps_seen()[-1]["packets"][0][3]
            runs.append((limit, header - accept, state, None if tag_read is None else tag_read - accept))
            env.log.info("limit %d, header %d clocks after the trigger: %s, tag read %s clocks after it", limit,
                         header - accept, STATE_NAMES[state], "none" if tag_read is None else tag_read - accept)

    await wait_writes(bench)
    await bench.finish()
    bench.assert_clean()

    def seeing_test(header):
        steps = max(0, -(-(header + HEADER_SEEN - FIRST_TEST) // WAIT_TEST_PERIOD))
        return FIRST_TEST + steps * WAIT_TEST_PERIOD

    for limit, header, state, _ in runs:
        expected = VALID if seeing_test(header) <= FIRST_TEST + limit + WAIT_LIMIT_AFTER else UNWRITTEN
        assert state == expected, f"limit {limit}, header {header} clocks after the trigger: first packet " \
                                  f"{STATE_NAMES[state]}, expected {STATE_NAMES[expected]}"

    # the last header that the last test of a limit of 31 sees, and one a clock later
    last = FIRST_TEST + 31 + WAIT_LIMIT_AFTER - HEADER_SEEN
    covered = {header for limit, header, _, _ in runs if limit == 31}
    assert {last, last + 1} <= covered, f"headers came at {sorted(covered)}, not at {last} and {last + 1}"

    # a read decided at the first test that sees the header starts a fixed time after that test
    starts = {tag_read - seeing_test(header) for limit, header, _, tag_read in runs if limit == 1000}
    assert len(starts) == 1, f"the tag read does not follow the test that first sees the header: {sorted(starts)}"
