"""Dump reader unit tests."""

import cocotb
from cocotb.triggers import RisingEdge

from rd_bench import (EXPIRED, MISSING, READ_ERROR, STATE_NAMES, UNWRITTEN, VALID, Dump, RdBench, Window)

# The budget of the specification for the dump rate on the large build
READ_RATE_BUDGET = 0.90

# Clocks from a landing on the frame-state inputs to the end of the wait, from the reader's
# three-clock retry (its part of the specification's eight)
WAIT_END_CLOCKS = 5


def make_bench(dut, seed, **options):
    bench = RdBench(dut, seed=seed, **options)
    if "f" not in options:
        bench.f = 4 if bench.build_name == "small" else 6
    return bench


def live_beam(bench, beam, newest, start=None, landed=None):
    """A live beam with its newest, start and landed frames; packets are written separately."""
    start = newest - 40 if start is None else start
    landed = newest - 2 if landed is None else landed
    bench.set_beam(beam, live=True, newest=newest, start=start, landed_valid=True, landed=landed)


def write_frames(bench, beam, channels, frames):
    for channel in channels:
        for frame in frames:
            bench.write_packet(beam, channel, frame)


def dump_of(bench, beam, channels, first, frames, cut=()):
    words = bench.random.getrandbits(128)
    ref = bench.random.getrandbits(64)
    windows = [Window(channel, first, frames, channel in cut) for channel in channels]
    return Dump(beam, windows, words, ref)


def states_of(outcomes):
    return [state for _, _, state, _ in outcomes]


def count(outcomes, state):
    return sum(1 for _, _, seen, _ in outcomes if seen == state)


def error_bursts(bench):
    return sum(1 for burst in bench.bursts if any(resp & 2 for _, _, resp in burst.beats))


def tag_read_hook(bench, beam, channel, frame, delay, action):
    """Run action a set number of clocks after the tag read of one packet is accepted."""
    address = bench.tag_address(beam, channel, frame)
    seen = {}

    def hook(env):
        if "cycle" not in seen:
            for burst in env.bursts:
                if burst.address == address and burst.length == 0:
                    seen["cycle"] = burst.cycle
        if "cycle" in seen and env.cycle >= seen["cycle"] + delay:
            action(env)
            return True
        return False

    bench.add_hook(hook)


def after_waiting(bench, clocks, action):
    """Run action once the reader has waited for this many clocks, and note the clock."""
    fired = {}

    def hook(env):
        if len(env.waiting_cycles) >= clocks:
            action(env)
            fired["cycle"] = env.cycle
            return True
        return False

    bench.add_hook(hook)
    return fired


@cocotb.test()
async def test_valid_packets(dut):
    """Landed frames with good tags read back valid, in order, under stalls on every channel."""
    bench = make_bench(dut, seed=21)
    bench.win_gap, bench.item_stall, bench.r_gap, bench.ar_stall = 0.3, 0.3, 0.2, 0.3
    await bench.start()
    beam = bench.beams - 1
    live_beam(bench, beam, newest=1000)
    channels = [0, 3, 4, bench.channels - 1]
    first = 999 - bench.max_packets
    write_frames(bench, beam, channels, range(first, 999))
    bench.queue_dump(dump_of(bench, beam, channels, first, bench.max_packets, cut=(3,)))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert states_of(outcomes) == [VALID] * len(channels) * bench.max_packets, states_of(outcomes)
    assert bench.err_pulses == 0
    bench.finish()


@cocotb.test()
async def test_addresses_wrap(dut):
    """Tag and data addresses wrap modulo 2^64 when the bases sit just below the top."""
    bench = make_bench(dut, seed=33)
    # the two regions must not share a word among the slots read here
    bench.data_base = (1 << 64) - 4096
    bench.tag_base = (1 << 64) - 6 * 16
    await bench.start()
    beam = 0
    live_beam(bench, beam, newest=11, start=0)
    channels = [0, 1, bench.channels - 1]
    write_frames(bench, beam, channels, range(0, 8))
    bench.queue_dump(dump_of(bench, beam, channels, 0, 8))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert states_of(outcomes) == [VALID] * len(outcomes)
    wrapped = [burst for burst in bench.bursts if burst.address < bench.data_base and burst.address < bench.tag_base]
    assert wrapped, "no read wrapped past 2^64"
    bench.finish()


@cocotb.test()
async def test_high_frames(dut):
    """Frames just below 2^40 and sample indices just below 2^63, where the low half of N - k borrows from a high
    half that is not zero: three frames expire by age and the one just inside the ring is valid."""
    bench = make_bench(dut, seed=34)
    await bench.start()
    ring = 1 << bench.f
    shift = bench.samples.bit_length() - 1
    bases = {0: 1 << 40, bench.beams - 1: (1 << 63) >> shift}
    for beam, base in bases.items():
        newest = base + 4
        live_beam(bench, beam, newest=newest, start=base - ring - 8, landed=newest - 2)
        first = newest - ring - 2
        write_frames(bench, beam, [5], range(first, newest - 1))
        bench.queue_dump(Dump(beam, [Window(5, first, bench.max_packets)], beam, base))
    await bench.drain()
    outcomes = bench.check_dumps()
    expected = [EXPIRED] * 3 + [VALID] * (bench.max_packets - 3)
    assert states_of(outcomes) == expected * len(bases), outcomes
    bench.finish()


@cocotb.test()
async def test_mixed_states(dut):
    """Expired, missing, read error, not written and valid packets in one dump, with error counts."""
    bench = make_bench(dut, seed=22, wait_limit=300)
    bench.item_stall, bench.r_gap = 0.2, 0.1
    await bench.start()
    beam = 0
    ring = 1 << bench.f
    newest = 2000
    live_beam(bench, beam, newest=newest, start=newest - ring - 6, landed=newest - 4)
    write_frames(bench, beam, [1, 2, 5], range(newest - ring + 1, newest - 3))
    # a random tag, a tag of another epoch and one of another restart count
    bench.memory[bench.tag_address(beam, 2, newest - 8)] = bench.random.getrandbits(128)
    bench.memory[bench.tag_address(beam, 2, newest - 7)] = bench.tag_word(beam, 2, newest - 7, 0, epoch=bench.epoch ^ 1)
    bench.memory[bench.tag_address(beam, 5, newest - 8)] = bench.tag_word(beam, 5, newest - 8, 1)
    # errors on a tag beat and on a data beat
    bench.error_addresses.add(bench.tag_address(beam, 1, newest - ring + 2))
    bench.error_addresses.add(bench.data_address(beam, 5, newest - 6) + 16 * (bench.data_beats - 1))
    # channel 1 starts three frames too old, channel 2 ends three frames short of landing
    windows = [Window(1, newest - ring - 2, bench.max_packets), Window(2, newest - 8, 8), Window(5, newest - 8, 5)]
    bench.queue_dump(Dump(beam, windows, 0x1234, 0x5678))
    await bench.drain()
    outcomes = bench.check_dumps()
    expected = {EXPIRED: 3, MISSING: 3, READ_ERROR: 2, UNWRITTEN: 3}
    expected[VALID] = len(outcomes) - sum(expected.values())
    seen = {state: count(outcomes, state) for state in expected}
    assert seen == expected, {STATE_NAMES[state]: number for state, number in seen.items()}
    assert bench.err_pulses == error_bursts(bench) == 2, (bench.err_pulses, error_bursts(bench))
    bench.finish()


@cocotb.test()
async def test_wait_runs_out(dut):
    """Frames that never land end as not written once the wait budget runs out, and nothing waits after it."""
    limit = 400
    bench = make_bench(dut, seed=23, wait_limit=limit)
    await bench.start()
    beam = 1 % bench.beams
    live_beam(bench, beam, newest=500, landed=496)
    write_frames(bench, beam, range(4), range(490, 497))
    # channel 0 waits for frame 497, channel 1 has only landed frames, channel 2 asks for 497 again
    windows = [Window(0, 495, 3), Window(1, 494, 3), Window(2, 496, 2)]
    bench.queue_dump(Dump(beam, windows, 1, 2))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert states_of(outcomes) == [VALID, VALID, UNWRITTEN, VALID, VALID, VALID, VALID, UNWRITTEN]
    assert bench.waiting_cycles, "the reader never waited"
    start = bench.waiting_cycles[0]
    spent = [cycle for cycle in bench.waiting_cycles if cycle > start + limit + 8]
    assert not spent, f"waiting again {spent[0] - start} clocks after the first wait began"
    first_unwritten = [item["cycle"] for item in bench.items if item["kind"] == 2 and item["state"] == UNWRITTEN][0]
    assert first_unwritten >= start + limit, "not written before the budget ran out"
    bench.finish()


@cocotb.test()
async def test_wait_lands(dut):
    """A dump waits for a frame that lands a while later and reads it valid."""
    bench = make_bench(dut, seed=24)
    await bench.start()
    beam = 0
    live_beam(bench, beam, newest=302, landed=299)
    write_frames(bench, beam, [7], range(296, 303))

    landed = after_waiting(bench, 200, lambda env: env.set_beam(beam, newest=304, landed=302))
    bench.queue_dump(Dump(beam, [Window(7, 298, 5)], 3, 4))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert states_of(outcomes) == [VALID] * 5
    # the wait ends at most five clocks after the landing shows, and the tag read goes out after it
    reads = [burst.cycle for burst in bench.bursts if burst.length == 0 and burst.cycle >= landed["cycle"]]
    assert reads, "no read after the frame landed"
    dut._log.info(f"first tag read {reads[0] - landed['cycle']} clocks after the landing showed")
    assert reads[0] - landed["cycle"] <= WAIT_END_CLOCKS + 1, f"tag read {reads[0] - landed['cycle']} clocks after landing"
    bench.finish()


@cocotb.test()
async def test_disable_ends_wait(dut):
    """Clearing the enable ends a wait at once, and landed packets after it are still read."""
    bench = make_bench(dut, seed=25)
    await bench.start()
    beam = 0
    live_beam(bench, beam, newest=80, landed=77)
    write_frames(bench, beam, [0, 1], range(70, 78))

    disabled = after_waiting(bench, 300, lambda env: setattr(env, "enable", 0))
    bench.queue_dump(Dump(beam, [Window(0, 77, 2), Window(1, 76, 2)], 5, 6))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert states_of(outcomes) == [VALID, UNWRITTEN, VALID, VALID]
    unwritten = [item["cycle"] for item in bench.items if item["kind"] == 2 and item["state"] == UNWRITTEN][0]
    assert unwritten < disabled["cycle"] + 20, "the wait did not end when the enable cleared"
    bench.finish()


@cocotb.test()
async def test_expired_at_recheck(dut):
    """The newest frame moves past k + 2^F - 1 while frame k is read, so k is expired and k + 1 is not."""
    bench = make_bench(dut, seed=26)
    await bench.start()
    beam = bench.beams - 1
    ring = 1 << bench.f
    live_beam(bench, beam, newest=3000, landed=2998)
    write_frames(bench, beam, [9], range(2990, 2999))
    target = 2993
    tag_read_hook(bench, beam, 9, target, 20, lambda env: env.set_beam(beam, newest=target + ring))
    bench.queue_dump(Dump(beam, [Window(9, target, 2)], 7, 8))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert outcomes[0][2:] == (EXPIRED, True), outcomes
    assert outcomes[1][2] == VALID, outcomes
    bench.finish()


def last_beat_hook(bench, beam, channel, frame, offset, action):
    """Run action so that it shows on the frame-state inputs offset clocks after the edge that
    accepts the last data beat of one packet's read."""
    address = bench.data_address(beam, channel, frame)

    def hook(env):
        for burst in env.bursts:
            if burst.address == address and len(burst.beats) == env.data_beats:
                if env.cycle == burst.beats[-1][0] + offset:
                    action(env)
                    return True
        return False

    bench.add_hook(hook)


@cocotb.test()
async def test_recheck_edge(dut):
    """The recheck sees a header that shows at the clock after the last data beat, and not one a clock later."""
    bench = make_bench(dut, seed=32)
    await bench.start()
    beam = 0
    ring = 1 << bench.f
    live_beam(bench, beam, newest=600, landed=598)
    write_frames(bench, beam, [2, 3], range(590, 599))
    last_beat_hook(bench, beam, 2, 594, 1, lambda env: env.set_beam(beam, newest=594 + ring))
    last_beat_hook(bench, beam, 3, 596, 2, lambda env: env.set_beam(beam, newest=596 + ring))
    bench.queue_dump(Dump(beam, [Window(2, 594, 1), Window(3, 596, 1)], 11, 12))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert outcomes == [(2, 594, EXPIRED, True), (3, 596, VALID, True)], outcomes
    bench.finish()


@cocotb.test()
async def test_restart_during_read(dut):
    """A restart to a lower index while reads are in flight expires them, and later frames wait for the new start."""
    bench = make_bench(dut, seed=27, wait_limit=200)
    await bench.start()
    beam = 0
    live_beam(bench, beam, newest=700, landed=698)
    write_frames(bench, beam, [4], range(690, 699))
    tag_read_hook(bench, beam, 4, 692, 30, lambda env: env.restart(beam, 100))
    frames = bench.max_packets
    bench.queue_dump(Dump(beam, [Window(4, 692, frames)], 9, 10))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert outcomes[0][2:] == (EXPIRED, True), outcomes
    assert VALID not in states_of(outcomes), outcomes
    assert states_of(outcomes)[-1] == UNWRITTEN, outcomes
    bench.finish()


async def random_dumps(dut, seed, restarts):
    bench = make_bench(dut, seed=seed, wait_limit=150)
    bench.win_gap, bench.item_stall, bench.r_gap, bench.ar_stall = 0.2, 0.4, 0.3, 0.2
    bench.latency = 40
    await bench.start()
    rng = bench.random
    ring = 1 << bench.f
    used = {}
    for beam in range(bench.beams):
        newest = rng.randrange(100, 10_000)
        live_beam(bench, beam, newest=newest, start=newest - ring - rng.randrange(0, 4),
                  landed=newest - rng.randrange(2, 5))
        channels = sorted(rng.sample(range(bench.channels), 4))
        used[beam] = channels
        write_frames(bench, beam, channels, range(newest - ring, newest + 1))
        for channel in channels:
            frame = rng.randrange(newest - ring - 2, newest)
            bench.memory[bench.tag_address(beam, channel, frame)] ^= 1 << rng.randrange(128)
            if rng.random() < 0.5:
                bench.error_addresses.add(bench.data_address(beam, channel, rng.randrange(newest - ring, newest)))
    # the small build's dumps are short, so it runs more of them
    for _ in range(4 if bench.build_name == "small" else 1):
        for beam in range(bench.beams):
            newest = bench.state[beam].newest
            windows = []
            for channel in used[beam]:
                first = rng.randrange(newest - ring - 2, newest - 1)
                windows.append(Window(channel, first, rng.randrange(1, bench.max_packets + 1), rng.random() < 0.3))
            bench.queue_dump(Dump(beam, windows, rng.getrandbits(128), rng.getrandbits(64)))

    # Newest frames step on in the background and their packets are written at once, so some
    # packets expire before or while they are read. With restarts, a beam now and then starts
    # afresh a little below or above its newest frame.
    def step(env):
        if env.cycle % 97 == 0:
            beam = env.random.randrange(env.beams)
            state = env.state[beam]
            newest = state.newest + 1
            write_frames(env, beam, used[beam], [newest])
            landed = newest - 2
            env.set_beam(beam, newest=newest, landed=landed, landed_valid=landed >= state.start)
        if restarts and env.cycle % 613 == 0:
            beam = env.random.randrange(env.beams)
            env.restart(beam, max(0, env.state[beam].newest + env.random.randrange(-12, 12)))
        return env.trailers() >= len(env.dumps)

    bench.add_hook(step)
    await bench.drain()
    outcomes = bench.check_dumps()
    restarted = [beam for beam in range(bench.beams) if bench.state[beam].restarts]
    dut._log.info(f"{len(outcomes)} packets: " + ", ".join(
        f"{count(outcomes, state)} {name}" for state, name in STATE_NAMES.items()) + f"; beams restarted {restarted}")
    assert len({state for _, _, state, _ in outcomes}) >= 3, outcomes
    assert not restarts or restarted, "no beam restarted"
    assert bench.err_pulses == error_bursts(bench)
    bench.finish()


@cocotb.test()
async def test_random_dumps(dut):
    """Back-to-back dumps on every beam, with frame states moving under them and stalls everywhere."""
    await random_dumps(dut, seed=28, restarts=False)


@cocotb.test()
async def test_random_restarts(dut):
    """Back-to-back dumps while beams restart below and above their newest frames."""
    await random_dumps(dut, seed=31, restarts=True)


@cocotb.test()
async def test_reset_mid_dump(dut):
    """A reset in mid-dump abandons it, and a dump whose start item waits at the first clock after reset runs whole."""
    bench = make_bench(dut, seed=29)
    await bench.start()
    beam = 0
    live_beam(bench, beam, newest=400)
    write_frames(bench, beam, range(6), range(390, 399))
    bench.queue_dump(dump_of(bench, beam, range(6), 391, bench.max_packets))
    while len(bench.items) < 12:
        await RisingEdge(dut.clk)
    await bench.reset()
    bench.queue_dump(dump_of(bench, beam, [2, 3], 392, 4))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert states_of(outcomes) == [VALID] * 8
    bench.finish()


@cocotb.test()
async def test_read_rate(dut):
    """R beats a clock over a long dump of valid packets with 100 clocks of read latency and a free dump stream."""
    bench = make_bench(dut, seed=30)
    bench.latency = 100
    await bench.start()
    beam = 0
    live_beam(bench, beam, newest=5000)
    channels = list(range(24 if bench.build_name == "large" else bench.channels))
    write_frames(bench, beam, channels, range(4998 - bench.max_packets, 4999))
    bench.queue_dump(dump_of(bench, beam, channels, 4999 - bench.max_packets, bench.max_packets))
    await bench.drain()
    outcomes = bench.check_dumps()
    assert states_of(outcomes) == [VALID] * len(outcomes)
    rate = bench.r_beats_total / (bench.r_last - bench.r_first + 1)
    dut._log.info(f"{bench.build_name} build: {bench.r_beats_total} R beats in {bench.r_last - bench.r_first + 1} "
                  f"clocks, {rate:.3f} R beats a clock (budget {READ_RATE_BUDGET:.2f} on the large build)")
    if bench.build_name == "large":
        assert rate >= READ_RATE_BUDGET, f"{rate:.3f} R beats a clock, budget {READ_RATE_BUDGET}"
    bench.finish()
