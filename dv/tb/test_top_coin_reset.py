"""Reset with lists waiting in the coincidence stage, then a new run over the same set indices."""

import cocotb
from mfb_model import ADDRESS, decode_candidate, decode_header

from mfb_bench import Bench
from mfb_driver import RESP_OKAY
from mfb_stimulus import Pulse, Traffic

TRIALS = 4
FLAG = 1
ARRIVAL = 100.0
PULSE_TRIALS = (1, 2)
SETTLE_CYCLES = 5000


def pulses(traffic, period, beam):
    index = traffic.period_index(period)
    return [Pulse(beam, trial, index, ARRIVAL, 1, 0, 0, 30.0) for trial in PULSE_TRIALS]


async def flag_mode(bench):
    await bench.driver.write(ADDRESS["COIN_CTRL"], FLAG, expect=RESP_OKAY)


@cocotb.test()
async def test_reset_with_lists_waiting(dut):
    """Beam 1 stops, beam 0's lists wait with their keys, and a reset must clear the keys and latest indices."""
    seed = 661
    bench = Bench(dut, seed=seed)
    await bench.start(beams=2, trials=TRIALS)
    build = bench.build
    await flag_mode(bench)
    before = Traffic(build, seed, beams=2, trials=TRIALS)
    await bench.enable()

    # Both beams in period 0, then beam 0 alone with a pulse in period 1 and noise in period 2
    blocks = before.periods(1)
    blocks += before.block_set(1, 0, pulses(before, 1, 0)) + before.block_set(2, 0)
    bench.send(blocks)
    await bench.env.wait_stream_drained()
    await bench.env.wait_cycles(SETTLE_CYCLES)
    await bench.driver.drain_ring()
    waiting = len(bench.model.coin.waiting)
    keys = [(key.beam, key.index - before.period_index(0)) for key in bench.model.coin.keys]
    bench.env.log.info("before the reset: %d lists in the ring, the model has %d waiting and keys %s",
                       len(bench.driver.lists), waiting, keys)
    assert waiting == 2, f"the model has {waiting} lists waiting at the reset, the test wants beam 0's two"
    assert len(bench.driver.lists) == len(bench.model.lists) == 2, \
        f"{len(bench.driver.lists)} lists reached the ring before the reset, the model judged {len(bench.model.lists)}"
    assert any(key[0] == 0 and key[1] >= build.block for key in keys), "beam 0's pulse left no key"
    bench.assert_clean()
    await bench.env.reset(cycles=5)

    # A fresh model expects nothing of the old run. Beam 1 now has the pulse, at the same set index and time.
    await bench.program(beams=2, trials=TRIALS, epoch=seed)
    await flag_mode(bench)
    await bench.enable()
    after = Traffic(build, seed + 1, beams=2, trials=TRIALS, start_index=before.start_index)
    blocks = after.block_set(0, 1) + after.block_set(0, 0)
    blocks += after.block_set(1, 1, pulses(after, 1, 1)) + after.block_set(1, 0)
    blocks += after.block_set(2, 0) + after.block_set(2, 1)
    await bench.run(blocks)
    await bench.finish()

    near = [decode_candidate(record) for records in bench.driver.lists for record in records[1:]
            if abs(decode_candidate(record)["toa"] / 16.0 - (after.period_index(1) + ARRIVAL)) < 64]
    assert near and all(item["beam"] == 1 and item["coin_mask"] == 0 for item in near), \
        f"beam 1's pulse gave {[(item['beam'], item['coin_mask']) for item in near]}"
    headers = [decode_header(records[0]) for records in bench.driver.lists]
    assert not any(header["partial"] for header in headers if not header["flush"]), "a list was judged partial"
