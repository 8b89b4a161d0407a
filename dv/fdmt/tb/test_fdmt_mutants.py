"""Short runs of the small build with a tight cycle limit, so that a fault that stalls the front end ends the test."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra
from test_fdmt_errors import send_overflowed


@cocotb.test()
async def test_two_sets_in_time(dut):
    """Two beams, two block sets each. A healthy front end sends them well within the limit, so a stalled stage or
    a second stage that reads while no set runs shows up as a watchdog failure or a wrong set."""
    bench = FdmtBench(dut, seed=53, max_cycles=400_000)
    build = await bench.start()
    await bench.configure(top=3 * build.channels, beams=2)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 53, count)
    bench.send_indices(0, count, spectra)
    await bench.drain(limit=300_000)
    bench.compare()
    await bench.check_counters()
    sent = sorted((item["beam"], item["index"] // build.block) for item in bench.observed_sets())
    bench.figure(f"block sets sent {sent} by clock {bench.cycle}")
    if len(sent) != 2 * build.beams:
        bench.error(f"{len(sent)} block sets sent, expected {2 * build.beams}")
    bench.report("two sets in time")


@cocotb.test()
async def test_overflow_then_same_index(dut):
    """Index 101 of beam 1 is dropped by an overflow, behind index 100 of both beams and index 101 of beam 0 in the
    FIFO's three places, and then sent again, so the indices stay consecutive and only the lost spectrum makes the
    beam restart at 101. Its block 0 is dropped and block 1 carries the first-block flag, as the model gives."""
    bench = FdmtBench(dut, seed=57, max_cycles=400_000)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 7, beams=2)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 57, count)
    burst = 100
    bench.send_indices(0, burst, spectra)
    for beam in range(bench.beams):
        bench.send(beam, burst, spectra(beam, burst))
    bench.send(0, burst + 1, spectra(0, burst + 1))
    send_overflowed(bench, 1, burst + 1, spectra(1, burst + 1))
    bench.idle_clocks(3 * bench.interval())
    bench.send(1, burst + 1, spectra(1, burst + 1))
    bench.idle_clocks(bench.interval())
    bench.send_indices(burst + 2, count - burst - 2, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    counters = bench.model.counters
    bench.figure(f"CNT_OVERFLOW {counters['CNT_OVERFLOW']}, CNT_RESTART {counters['CNT_RESTART']}, "
                 f"CNT_GAP {counters['CNT_GAP']}, block sets sent {len(bench.observed_sets())}")
    if counters["CNT_OVERFLOW"] == 0 or counters["CNT_GAP"] != 0:
        bench.miss("the overflow case did not drop a spectrum without a gap")
    bench.report("overflow then the same index")


class RestartCount:
    """Restarts admitted less restart markers returned from the corner turn, watched on the wires between the
    units, with the most seen at once."""

    def __init__(self, dut):
        self.admitted = dut.in_new_valid
        self.flagged = dut.in_new_restart
        self.returned = dut.turn_restart_valid
        self.pending = 0
        self.most = 0

    def step(self, cycle, in_reset):
        if in_reset:
            self.pending = 0
            return
        if int(self.admitted.value) and int(self.flagged.value):
            self.pending += 1
        if int(self.returned.value):
            self.pending -= 1
        self.most = max(self.most, self.pending)


async def restarts_behind_a_write(dut, seed, restarts):
    """Write responses are held while beam 0 restarts at several indices in a row, so every restart marker waits
    behind the flushed tile of the first one. Once the responses return, the markers come back one by one, and the
    block set after the last restart must still be sent as the model gives."""
    bench = FdmtBench(dut, seed=seed, max_cycles=400_000)
    build = await bench.start()
    await bench.configure(top=3 * build.channels + 5, beams=1)
    count = RestartCount(dut)
    bench.ticker.add(count.step)
    first = 200
    last = first + restarts - 1
    end = 2 * build.block + build.trials + 16
    spectra = Spectra(build, seed, end)

    # Index 20 leaves tile 2 open, so the first restart flushes it and its marker queues behind the flush
    bench.send_indices(0, 21, spectra)
    await bench.drain()
    bench.memory.hold_b = True
    for index in range(first, last + 1):
        bench.send(0, index, spectra(0, index), restart=True)
        bench.idle_clocks(bench.interval())
    await bench.wait_until(bench.source.idle, 100_000, "the input queue emptying")
    await bench.cycles(4 * bench.interval())
    held = count.pending
    bench.memory.hold_b = False

    bench.send_indices(last + 1, end - last - 1, spectra)
    await bench.drain(limit=300_000)
    bench.compare()
    await bench.check_counters()
    sent = sorted((item["beam"], item["index"] // build.block) for item in bench.observed_sets())
    bench.figure(f"restarts pending while the responses were held {held}, most {count.most}, "
                 f"pending at the end {count.pending}, block sets sent {sent} by clock {bench.cycle}")
    if held != restarts or count.most != restarts:
        bench.miss(f"{held} restarts pending under the hold, expected {restarts}")
    if not any(item.block >= 1 and item.first for item in bench.model.sets):
        bench.miss("the model sends no block after the restarts")
    return bench


@cocotb.test()
async def test_seven_restarts_behind_a_write(dut):
    """Seven restarts pending, the most that the second stage's count of restart markers holds."""
    bench = await restarts_behind_a_write(dut, 61, 7)
    bench.report("seven restarts behind a write")


@cocotb.test()
async def test_nine_restarts_behind_a_write(dut):
    """Nine restarts pending, past what the second stage's count of restart markers holds."""
    bench = await restarts_behind_a_write(dut, 62, 9)
    bench.report("nine restarts behind a write")
