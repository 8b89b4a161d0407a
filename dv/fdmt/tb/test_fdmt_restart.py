"""Gaps and restarts: partial tiles at a gap, the restart flag and a restart to a lower index, on the small build."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra
from test_fdmt_mutants import RestartCount


async def two_runs(dut, seed, first_count, second_first, second_count, restart_at=(), drain_between=False,
                   beams=1):
    bench = FdmtBench(dut, seed=seed)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=beams)
    spectra = Spectra(build, seed, second_first + second_count + 8)
    bench.send_indices(0, first_count, spectra)
    if drain_between:
        await bench.drain()
    bench.send_indices(second_first, second_count, spectra, restart_at=restart_at)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    counters = bench.model.counters
    bench.figure(f"block sets sent {len(bench.observed_sets())}, CNT_RESTART {counters['CNT_RESTART']}, "
                 f"CNT_GAP {counters['CNT_GAP']}, CNT_DROP_RESTART {counters['CNT_DROP_RESTART']}")
    return bench


@cocotb.test()
async def test_gap_leaves_partial_tile(dut):
    """Spectrum T + A - 1, the one after block 0's span, is lost and the stream resumes 29 indices on. Block 0's last
    tile holds 7 of 8 spectra, so only the flush at the restart makes it ready, and the gap is not a multiple of 8,
    so the next run starts in the middle of a tile."""
    build_block, trials = 256, 16
    last = build_block + trials - 2
    bench = await two_runs(dut, 21, last + 1, last + 30, 3 * build_block)
    if not any(item.block == 0 for item in bench.model.sets):
        bench.miss("the model sends no block 0")
    if bench.model.counters["CNT_GAP"] != 1:
        bench.miss("the gap was not counted once")
    bench.report("gap with a partial tile")


@cocotb.test()
async def test_restart_flag(dut):
    """The restart flag on a spectrum whose index follows on: the straddling blocks are dropped and the first block
    after it carries the first-block flag."""
    block = 256
    bench = await two_runs(dut, 22, block + 100, block + 100, 3 * block, restart_at={(0, block + 100)})
    if not any(item.first and item.block > 0 for item in bench.model.sets):
        bench.miss("no first-block flag after the restart")
    bench.report("restart flag")


@cocotb.test()
async def test_restart_to_lower_index(dut):
    """After the output has drained, the stream restarts at a lower index, so every open set of the beam is dropped
    and the new rows reuse the old ring positions."""
    block = 256
    bench = await two_runs(dut, 23, 2 * block + 40, 100, 3 * block, drain_between=True)
    bench.report("restart to a lower index")


@cocotb.test()
async def test_input_overflow(dut):
    """Three spectra of one beam back to back, where the input FIFO holds two, so the third is lost whole and the
    beam restarts at the next one. Stage 1 reads a channel a clock, so the first spectrum cannot have left the
    FIFO 18 clocks after its header."""
    bench = FdmtBench(dut, seed=24)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    spectra = Spectra(build, 24, 4 * build.block)
    burst = build.block + 44
    bench.send_indices(0, burst, spectra)
    bench.idle_clocks(2 * bench.interval())
    for index in range(burst, burst + build.beams + 1):
        bench.send(0, index, spectra(0, index), overflow=index == burst + build.beams)
    bench.idle_clocks(4 * bench.interval())
    bench.send_indices(burst + build.beams + 1, 3 * build.block, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    counters = bench.model.counters
    bench.figure(f"block sets sent {len(bench.observed_sets())}, CNT_OVERFLOW {counters['CNT_OVERFLOW']}, "
                 f"CNT_RESTART {counters['CNT_RESTART']}, CNT_DROP_RESTART {counters['CNT_DROP_RESTART']}")
    if counters["CNT_OVERFLOW"] != 1:
        bench.miss("the model does not count one overflow")
    bench.report("input overflow")


@cocotb.test()
async def test_restarts_to_lower_indices_behind_a_write(dut):
    """After block sets 0 and 1 of beam 0 have gone out, the write responses are held and the beam restarts at
    indices 0 to 7, each with the restart flag, so eight restart markers wait behind the flushed tile. The new run's
    first block is block 1, which may only go out once its own spectra are written, as the model gives."""
    bench = FdmtBench(dut, seed=25, max_cycles=1_000_000)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=1)
    count = RestartCount(dut)
    bench.ticker.add(count.step)
    restarts = 8
    old_end = 2 * build.block + 2 * build.trials + 57
    new_end = 3 * build.block + build.trials + 16
    spectra = Spectra(build, 25, old_end + 8)
    # The new run's spectra differ from the old run's at every index, so a block made from old rows shows
    fresh = Spectra(build, 26, new_end + 8)

    bench.send_indices(0, old_end, spectra)
    await bench.drain()
    bench.memory.hold_b = True
    for index in range(restarts):
        bench.send(0, index, fresh(0, index), restart=True)
        bench.idle_clocks(bench.interval())
    await bench.wait_until(bench.source.idle, 100_000, "the input queue emptying")
    await bench.cycles(4 * bench.interval())
    held = count.pending
    released = bench.cycle
    bench.memory.hold_b = False

    bench.send_indices(restarts, new_end - restarts, fresh)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    sent = [(item["beam"], item["index"] // build.block, item["blocks"][0][0]) for item in bench.observed_sets()]
    bench.figure(f"restarts pending while the responses were held {held}, released at clock {released}, block "
                 f"sets sent (beam, block, clock) {sent}")
    if held != restarts:
        bench.miss(f"{held} restarts pending under the hold, expected {restarts}")
    bench.report("restarts to lower indices behind a write")
