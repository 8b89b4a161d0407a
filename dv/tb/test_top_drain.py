"""Disable while the open block set of a beam already holds closed clusters."""

import cocotb

from mfb_bench import Bench
from mfb_driver import COIN_FLAG, IRQ_BITS, RESP_OKAY, STATUS_IDLE
from mfb_model.records import decode_header
from mfb_model.templates import raw_pulse
from mfb_stimulus import Traffic, quantize

TRIALS = 3
SIGMA = 100.0
AREA = 6000.0
DISABLE_DELAY = 50
IDLE_LIMIT = 30000
IDLE_POLL = 64


def add_pulse(block, build, offset):
    # FWHM 1 at level 1 is FWHM 2 raw samples
    block.samples = quantize(block.samples + AREA * raw_pulse(build.block, offset, 0, 0, 1))


async def stop_with_closed_cluster(dut, seed, carried=False, coin=False):
    bench = Bench(dut, seed=seed)
    await bench.start(beams=1, trials=TRIALS)
    if coin:
        await bench.expect_ok("COIN_CTRL", COIN_FLAG)
    build = bench.build
    env = bench.env
    traffic = Traffic(build, seed, beams=1, trials=TRIALS, noise_sigma=SIGMA)
    stopped_index = traffic.period_index(3)
    await bench.enable()

    # Three whole sets, then the fourth without its last trial
    blocks = [block for period in range(3) for block in traffic.block_set(period, 0, first=False)]
    stopped = traffic.block_set(3, 0, trials=TRIALS - 1, first=False)
    if carried:
        add_pulse(blocks[-TRIALS], build, build.block - 25.0)
    else:
        add_pulse(stopped[0], build, 100.3)
    bench.send(blocks + stopped)

    # The stimulus must leave a cluster closed into the open set by the end event of trial 1
    current = bench.model.open_set
    assert current is not None and current.index == stopped_index and current.last_trial == TRIALS - 2
    assert current.closed, "the model closed no cluster into the open set before the disable"
    assert any(cluster.carried for cluster in current.closed) == carried

    await env.wait_stream_drained()
    last_beat = env.stream_monitor.accepted[-1]
    await env.wait_cycles(last_beat + DISABLE_DELAY - env.cycle)
    await bench.driver.write("CTRL", 0, expect=RESP_OKAY)
    await wait_for_idle(bench)

    irq_status = await bench.driver.read_value("IRQ_STATUS")
    assert irq_status >> IRQ_BITS["idle"] & 1, f"IRQ_STATUS {irq_status:#x} does not show idle reached"
    assert int(dut.irq.value) == 1, "irq is low with IRQ_STATUS.idle set and enabled"

    bench.sync_model()
    bench.model.flush()
    await bench.driver.drain_ring()
    counters = await bench.driver.counters()
    bench.check(counters)

    lists = [records for records in bench.driver.lists if decode_header(records[0])["index"] == stopped_index]
    assert len(lists) == 1, f"{len(lists)} lists of the stopped set {stopped_index:#x} in the ring"
    assert decode_header(lists[0][0])["count"] >= 1, "the list of the stopped set holds no cluster"
    assert counters["CNT_LIST"] == 4, f"CNT_LIST is {counters['CNT_LIST']}, expected 4"
    return bench


async def wait_for_idle(bench):
    env = bench.env
    driver = bench.driver
    disabled = env.cycle
    while True:
        status = await driver.read_value("STATUS")
        if status & STATUS_IDLE:
            return
        if env.cycle - disabled > IDLE_LIMIT:
            lists = await driver.read_value("CNT_LIST")
            raise AssertionError(f"STATUS is {status:#x} and CNT_LIST {lists} {env.cycle - disabled} cycles "
                                 "after the disable, and idle has not risen")
        await env.wait_cycles(IDLE_POLL)
        await driver.drain_ring()


@cocotb.test()
async def test_disable_after_end_event_close(dut):
    """A cluster of trial 0 swept closed at trial 1's end event, then a disable before trial 2."""
    bench = await stop_with_closed_cluster(dut, 1201)
    assert bench.env.trig_sink.triggers, "the pulse sent no trigger"


@cocotb.test()
async def test_disable_after_carried_close(dut):
    """A carried cluster swept closed at trial 1's end event, then a disable before trial 2."""
    await stop_with_closed_cluster(dut, 1202, carried=True)


@cocotb.test()
async def test_disable_after_end_event_close_flag_mode(dut):
    """As test_disable_after_end_event_close, with the coincidence stage in the flag mode."""
    bench = await stop_with_closed_cluster(dut, 1203, coin=True)
    assert bench.env.trig_sink.triggers, "the pulse sent no trigger"


@cocotb.test()
async def test_flush_lists_after_the_coincidence_drain(dut):
    """Two beams in the flag mode, each with a cluster carried out of the third period. Beam 0 stops before the last
    trial of the fourth, so its carried cluster closes into the open set, and beam 1 stops after the third. Every
    unit is idle long before the disable, and the list that the flush closes must be judged by its own pass, before
    beam 1's flush list can mark its cluster."""
    seed = 1204
    bench = Bench(dut, seed=seed)
    await bench.start(beams=2, trials=TRIALS)
    await bench.expect_ok("COIN_CTRL", COIN_FLAG)
    build = bench.build
    env = bench.env
    traffic = Traffic(build, seed, beams=2, trials=TRIALS, noise_sigma=SIGMA)
    stopped_index = traffic.period_index(3)
    await bench.enable()

    blocks = []
    for period in range(3):
        for beam in range(2):
            sets = traffic.block_set(period, beam, first=False)
            if period == 2:
                add_pulse(sets[0], build, build.block - 25.0)
            blocks += sets
    blocks += traffic.block_set(3, 0, trials=TRIALS - 1, first=False)
    bench.send(blocks)
    current = bench.model.open_set
    assert current is not None and current.beam == 0 and current.index == stopped_index
    assert any(cluster.carried for cluster in current.closed), "no carried cluster closed into the open set"

    await env.wait_stream_drained()
    await env.wait_cycles(3000)
    await bench.driver.write("CTRL", 0, expect=RESP_OKAY)
    await wait_for_idle(bench)

    bench.sync_model()
    bench.model.flush()
    await bench.driver.drain_ring()
    counters = await bench.driver.counters()
    bench.check(counters)

    # The stopped set's list is judged partial with its record unflagged, and beam 1's flush list flags its own
    headers = [decode_header(records[0]) for records in bench.driver.lists]
    stopped = [header for header in headers if header["index"] == stopped_index]
    flushed = [header for header in headers if header["flush"] and header["beam"] == 1]
    assert len(stopped) == 1 and stopped[0]["partial"] and stopped[0]["count"] >= 1, f"stopped set's list {stopped}"
    assert stopped[0]["flagged"] == 0, "the stopped set's list was judged after beam 1's flush list"
    assert len(flushed) == 1 and flushed[0]["flagged"] >= 1, f"beam 1's flush list {flushed}"
