"""Random coincidence traffic on fixed seeds: interference, lone pulses, a beam that pauses, and a full ring."""

import cocotb
import numpy as np
from mfb_model import ADDRESS

from mfb_bench import Bench
from mfb_driver import RESP_OKAY
from mfb_stimulus import Pulse, Traffic

TRIALS = 6
PERIODS = 15
FLAG, DROP, VETO = 1, 2, 1 << 4
TRIG = 0x01800


def plan(build, traffic, rng):
    """Block sets of both beams with interference and lone pulses. Beam 1 pauses for a random stretch of periods."""
    pause = int(rng.integers(2, 5))
    paused = range(pause, pause + int(rng.integers(9, 11)))
    blocks = []
    for period in range(PERIODS):
        index = traffic.period_index(period)
        beams = [0] if period in paused else [0, 1]
        if len(beams) == 2 and rng.random() < 0.5:
            beams.reverse()
        pulses = []
        if period and rng.random() < 0.7:
            arrival = float(rng.uniform(40, build.block - 40))
            level = int(rng.integers(0, 3))
            low = int(rng.integers(0, TRIALS - 1))
            snr = float(rng.uniform(18, 40))
            for beam in beams:
                # Each beam sees the event a few samples apart, sometimes one trial off
                shift = int(rng.integers(0, 2))
                trials = [trial for trial in (low + shift, low + shift + 1) if trial < TRIALS]
                pulses += [Pulse(beam, trial, index, arrival + float(rng.uniform(-6, 6)), level, 0, 0, snr)
                           for trial in trials]
        if period and rng.random() < 0.6:
            beam = beams[int(rng.integers(len(beams)))]
            pulses.append(Pulse(beam, int(rng.integers(TRIALS)), index, float(rng.uniform(40, build.block - 40)),
                                int(rng.integers(0, 3)), 1, 0, float(rng.uniform(15, 40))))
        for beam in beams:
            blocks += traffic.block_set(period, beam, [pulse for pulse in pulses if pulse.beam == beam])
    return blocks, paused


async def run_random(dut, seed, ring_size, drain_every):
    rng = np.random.default_rng(seed)
    mode = (FLAG, DROP)[seed % 2] | (VETO if rng.random() < 0.7 else 0)
    coin_time = int(rng.integers(0, 40))
    coin_trial = int(rng.integers(0, 3))
    bench = Bench(dut, seed=seed, stream_pause=0.3, memory_ready=0.6, trigger_ready=0.3, axil_pause=0.3)
    await bench.start(trials=TRIALS, ring_size=ring_size, thresholds={"TRIG": TRIG})
    build = bench.build
    for name, value in (("COIN_CTRL", mode), ("COIN_TIME", coin_time), ("COIN_TRIAL", coin_trial)):
        await bench.driver.write(ADDRESS[name], value, expect=RESP_OKAY)
    bench.drops_allowed = True
    bench.trigger_drops_allowed = True
    traffic = Traffic(build, seed, trials=TRIALS)
    await bench.enable()
    blocks, paused = plan(build, traffic, rng)
    await bench.run(blocks, drain_every=drain_every)
    counters = await bench.finish()

    coin = {}
    for name in ("CNT_COIN_FLAG", "CNT_COIN_DROP", "CNT_COIN_VETO", "CNT_COIN_PARTIAL"):
        coin[name] = await bench.driver.read_value(ADDRESS[name])
        if coin[name] != bench.model.counters[name]:
            bench.env.error(f"{name} is {coin[name]}, the model counts {bench.model.counters[name]}")
    bench.env.log.info("mode %#x, COIN_TIME %d, COIN_TRIAL %d, beam 1 paused in periods %d to %d: %s, "
                       "%d lists (%d dropped), %d triggers (%d dropped)", mode, coin_time, coin_trial, paused.start,
                       paused.stop - 1, coin, len(bench.driver.lists), counters["CNT_LIST_DROP"], counters["CNT_TRIG"],
                       counters["CNT_TRIG_DROP"])
    bench.assert_clean()
    assert coin["CNT_COIN_FLAG"] > 0, "no record was flagged, so the traffic missed the case"
    assert coin["CNT_COIN_PARTIAL"] > 0, "no list was judged partial while beam 1 paused"
    if ring_size < 2 * (build.K + 1):
        assert counters["CNT_LIST_DROP"] > 0, "the small ring never filled, so no judged list met a full ring"


@cocotb.test()
async def test_random_coincidence_seed671(dut):
    """Random interference in the drop mode or the flag mode, by seed, with a pause of beam 1 and a small ring."""
    await run_random(dut, 671, ring_size=8, drain_every=8000)


@cocotb.test()
async def test_random_coincidence_seed672(dut):
    """The same on another seed, in the other mode."""
    await run_random(dut, 672, ring_size=8, drain_every=8000)


@cocotb.test()
async def test_random_coincidence_seed673(dut):
    """The same with a ring that never fills."""
    await run_random(dut, 673, ring_size=512, drain_every=256)
