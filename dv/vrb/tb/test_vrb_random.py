"""Random traffic on the small build: both beams streaming, triggers for old, landed, open and future frames, short
and late packets, error responses and backpressure, all checked by the model."""

import random

import cocotb

from vrb_bench import VrbBench, dispersed_delays, landed_ring, wait_writes


async def random_traffic(dut, seed):
    bench = VrbBench(dut, seed=seed, dump_ready=0.6, volt_gap=0.1, trig_gap=0.3, max_cycles=400000)
    build = await bench.start()
    rng = random.Random(seed)
    ratio = rng.choice([0x100, 0x180, 0x200])
    await bench.configure(f=4, ratio=ratio, pre=rng.randrange(24), post=rng.randrange(24), wait_limit=5000,
                          delays=dispersed_delays(build, step=0.25))
    memory = bench.env.memory
    memory.write_error = lambda ordinal, address, beats: 2 if rng.random() < 0.01 else 0
    memory.read_error = lambda ordinal, address, beats: 3 if rng.random() < 0.01 else 0
    await landed_ring(bench, [0, 1], range(6))

    newest = [5, 5]
    for step in range(24):
        beam = rng.randrange(build.beams)
        frame = newest[beam] + 1
        beats = []
        order = list(range(build.channels))
        rng.shuffle(order)
        for channel in order:
            kind = rng.random()
            if kind < 0.03:
                beats += bench.packet_beats(beam, channel, frame, data_beats=rng.randrange(build.data_beats))
            elif kind < 0.06:
                beats += bench.packet_beats(beam, channel, max(frame - 3, 0))
            else:
                beats += bench.packet_beats(beam, channel, frame)
        newest[beam] = frame
        bench.send_beats(beats)
        if rng.random() < 0.5:
            # old, landed, open or a few frames ahead, which the stream reaches well inside the wait limit
            target = rng.choice([frame - 20, frame - 6, frame - 3, frame, frame + 2])
            level = rng.randrange(4)
            toa = (max(target, 0) * build.samples << 8) // ratio
            bench.send_trigger(*bench.trigger_words(toa, level=level, trial=rng.randrange(8), beam=beam))
    # let every frame that a trigger may wait for arrive and land
    for beam in range(build.beams):
        bench.send_frames(beam, range(newest[beam] + 1, newest[beam] + 6))
    await bench.wait_streams()
    await wait_writes(bench)
    await bench.finish()
    bench.assert_clean(exact=False)
    bench.env.log.info("states %s, %d packets with more than one possible state", bench.state_counts(),
                       len(bench.model.ambiguous))


@cocotb.test()
async def test_random_seed101(dut):
    """Random traffic, seed 101."""
    await random_traffic(dut, 101)


@cocotb.test()
async def test_random_seed102(dut):
    """Random traffic, seed 102."""
    await random_traffic(dut, 102)
